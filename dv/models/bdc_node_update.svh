// state changes of one frame at one node, applied when its last byte has
// arrived and dropped when the frame was cut before the node
class bdc_node_update;
  real            commit_time;
  bdc_model_frame frame;
  int             visit;
  bit             cyclic;
  logic [15:0]    cycle;
  int unsigned    write_offset[$];
  byte unsigned   write_value [$];
  bit             latch_valid;
  int             latch_port;
  logic [31:0]    latch_value;
  bit             sample_valid;
  real            sample_error;
  real            sample_own;
endclass
