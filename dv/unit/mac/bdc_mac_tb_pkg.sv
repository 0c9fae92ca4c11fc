package bdc_mac_tb_pkg;

  typedef byte unsigned bytes_t[$];

  // msb-first crc on bit-reversed bytes, kept apart from the design's reflected form
  function automatic logic [7:0] reverse8(input logic [7:0] value);
    for (int i = 0; i < 8; i++) reverse8[i] = value[7-i];
  endfunction

  function automatic logic [31:0] reverse32(input logic [31:0] value);
    for (int i = 0; i < 32; i++) reverse32[i] = value[31-i];
  endfunction

  function automatic logic [31:0] crc32(input bytes_t data, input int count);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int n = 0; n < count; n++) begin
      crc ^= {reverse8(data[n]), 24'd0};
      for (int i = 0; i < 8; i++) crc = crc[31] ? (crc << 1) ^ 32'h04C1_1DB7 : crc << 1;
    end
    return ~reverse32(crc);
  endfunction

  function automatic void append_fcs(ref bytes_t data);
    logic [31:0] fcs;
    fcs = crc32(data, data.size());
    for (int i = 0; i < 4; i++) data.push_back(fcs[8*i+:8]);
  endfunction

  // expected delivery of one received frame
  class rx_expect;
    int                             index;
    bytes_t                         payload;
    bdc_pkg::bdc_rx_status_t        status;
    logic                    [31:0] sfd_count;
    bit                             sfd_seen;
    bit                             prefix_only;
    bit                             may_vanish;
    bit                             may_overflow;
    bit                             clear_at_end;
    int                             clear_delay;
  endclass

  // receiver model: bytes after the sfd up to the end of rx_dv or the cut
  function automatic rx_expect model_rx(input bytes_t sent, input bit error_seen, input bit cut);
    rx_expect        expect_frame;
    int              count;
    int              kept;
    logic     [31:0] fcs;
    expect_frame = new();
    count = sent.size();
    kept = (count > 1518 ? 1518 : count) - 4;
    if (kept <= 0) begin
      expect_frame.payload.push_back(8'h00);
    end else begin
      for (int i = 0; i < kept; i++) expect_frame.payload.push_back(sent[i]);
    end
    expect_frame.status = '0;
    if (count < 4) begin
      expect_frame.status.fcs_error = 1'b1;
    end else begin
      fcs = {sent[count-1], sent[count-2], sent[count-3], sent[count-4]};
      expect_frame.status.fcs_error = crc32(sent, count - 4) != fcs;
    end
    expect_frame.status.runt = count < 64;
    expect_frame.status.oversize = count > 1518;
    expect_frame.status.rx_error = error_seen;
    expect_frame.status.truncated = cut;
    return expect_frame;
  endfunction

  typedef enum int {
    OUTCOME_LAUNCHED,
    OUTCOME_LATE,
    OUTCOME_ABORTED
  } tx_outcome_e;

  // expected transmission of one pushed frame
  class tx_expect;
    bytes_t             data;
    bit                 timed;
    logic        [31:0] launch;
    logic        [ 7:0] id;
    tx_outcome_e        outcome;
    logic        [31:0] sfd_seen;
    bit                 seen;
    longint             push_cycle;
    // no other frame outstanding when its first word was taken
    bit                 alone;
  endclass

endpackage
