class bdc_tb_return_hook extends bdc_model_return_hook;

  int unsigned     ring;
  bit              busy[int];
  fault_e          plan[longint unsigned][int unsigned];
  int unsigned     slot_of[int];
  longint unsigned cycle_of[int];
  fault_e          applied[int];
  int unsigned     changed[int];
  int unsigned     random_faults;
  fault_e          all_faults                            = FAULT_NONE;
  bdc_model_random random;

  function new(int unsigned ring_index, int unsigned seed_value);
    ring   = ring_index;
    random = new(seed_value, 900 + ring_index);
  endfunction

  static function int key(logic [15:0] tag_word);
    return int'(tag_word[13:0]);
  endfunction

  virtual function bit alter(bdc_model_frame frame, int port);
    int k;
    fault_e fault;
    logic [15:0] word;
    word = frame.tag_word();
    k = key(word);
    if (!slot_of.exists(k)) return 1'b1;
    fault = FAULT_NONE;
    if (plan.exists(cycle_of[k]) && plan[cycle_of[k]].exists(slot_of[k]))
      fault = plan[cycle_of[k]][slot_of[k]];
    if (fault == FAULT_NONE) fault = all_faults;
    if (fault == FAULT_NONE && random_faults > 0 && random.below(100) < random_faults) begin
      fault = fault_e'(1 + random.below(5));
    end
    if (fault == FAULT_NONE) return 1'b1;
    applied[k] = fault;
    case (fault)
      FAULT_DROP: return 1'b0;
      FAULT_BAD_FCS: frame.inject = INJECT_BAD_FCS;
      FAULT_WRONG_TAG: begin
        logic [9:0] other;
        other = word[9:0];
        do other = other + 10'd37; while (busy.exists(int'({word[13:10], other})));
        word[9:0] = other;
        frame.put16(TAG_OFFSET, word);
      end
      FAULT_STALE_GEN: begin
        word[13:10] = word[13:10] + 4'd5;
        frame.put16(TAG_OFFSET, word);
      end
      FAULT_LENGTH: repeat (4) frame.data.push_back(8'h00);
      default: ;
    endcase
    changed[key(word)] = changed.exists(key(word)) ? changed[key(word)] + 1 : 1;
    return 1'b1;
  endfunction

endclass
