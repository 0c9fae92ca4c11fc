// A process that waits inside a class method is woken by the simulator at
// every scheduling step, so the box holds no wait of its own. The module
// that fills a box triggers an event beside it and gives a task that waits
// on that event.
class bdc_model_frame_box;

  bdc_model_frame frames[$];

  function void put(bdc_model_frame frame);
    frames.push_back(frame);
  endfunction

  function bit try_get(output bdc_model_frame frame);
    if (frames.size() == 0) return 1'b0;
    frame = frames.pop_front();
    return 1'b1;
  endfunction

  function int size();
    return frames.size();
  endfunction

endclass
