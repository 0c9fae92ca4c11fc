// called by a ring model for every frame it is about to deliver to a block
// port; a test extends it to damage or drop returns, and returning zero
// drops the frame
class bdc_model_return_hook;

  virtual function bit alter(bdc_model_frame frame, int port);
    return 1'b1;
  endfunction

endclass
