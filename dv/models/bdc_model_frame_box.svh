class bdc_model_frame_box;

  bdc_model_frame frames[$];
  event           arrived;

  function void put(bdc_model_frame frame);
    frames.push_back(frame);
    ->arrived;
  endfunction

  task get(output bdc_model_frame frame);
    while (frames.size() == 0) @(arrived);
    frame = frames.pop_front();
  endtask

  function bit try_get(output bdc_model_frame frame);
    if (frames.size() == 0) return 1'b0;
    frame = frames.pop_front();
    return 1'b1;
  endfunction

  function int size();
    return frames.size();
  endfunction

endclass
