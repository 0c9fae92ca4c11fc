class bdc_model_datagram;

  bdc_cmd_e     command;
  logic [31:0]  address;
  byte unsigned out_data[$];
  int unsigned  in_len;
  logic [15:0]  wkc;

  function new(bdc_cmd_e command_value = CMD_NOP, logic [31:0] address_value = '0, int unsigned in_length = 0);
    command = command_value;
    address = address_value;
    in_len = in_length;
    wkc = '0;
  endfunction

endclass
