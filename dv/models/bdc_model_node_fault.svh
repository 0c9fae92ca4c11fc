// asked by a node for every frame that it would process; by itself it
// applies one action to every frame of one node, and a test extends it to
// choose frames
typedef enum int {
  NODE_FAULT_NONE,
  NODE_FAULT_PASS,
  NODE_FAULT_NO_WKC
} bdc_node_fault_e;

class bdc_model_node_fault;

  int unsigned     node;
  bdc_node_fault_e action = NODE_FAULT_NONE;

  virtual function bdc_node_fault_e act(bdc_model_frame frame, int unsigned index, real at);
    return index == node ? action : NODE_FAULT_NONE;
  endfunction

endclass
