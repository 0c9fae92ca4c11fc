// receive errors injected by the PHY, and the PHY's checks of the block's stream
task automatic test_phy_errors();
  bdc_model_datagram datagrams[$];
  bdc_model_frame frame;
  bdc_model_frame returned;
  bdc_model_inject_e kinds[$];
  int indices[$];
  real sent_at;
  int unsigned violations;
  $display("bdc_models_tb: PHY errors");
  u_ring.configure(2, seed);
  datagrams.push_back(type_read());

  kinds = '{INJECT_NONE, INJECT_BAD_FCS, INJECT_RX_ER, INJECT_TRUNCATE, INJECT_RUNT, INJECT_OVERSIZE};
  indices = '{0, 0, 10, 30, 40, 1600};
  foreach (kinds[i]) begin
    frame = build_frame(header(), datagrams);
    frame.inject = kinds[i];
    frame.inject_index = indices[i];
    u_main.flush();
    u_ring.u_phy_p.send(frame);
    u_main.receive(0, 30000.0, returned);
    check(returned != null, $sformatf("%s: nothing received", kinds[i].name()));
    if (returned == null) continue;
    check(!returned.preamble_error, $sformatf("%s: preamble", kinds[i].name()));
    case (kinds[i])
      INJECT_NONE: check(returned.fcs_ok && !returned.rx_error && returned.data == frame.data, "clean frame");
      INJECT_BAD_FCS: check(!returned.fcs_ok && returned.data == frame.data, "bad FCS");
      INJECT_RX_ER: check(returned.fcs_ok && returned.rx_error, "receive error");
      INJECT_TRUNCATE: check(!returned.fcs_ok && returned.data.size() + 4 == 30, "truncation");
      INJECT_RUNT: check(returned.fcs_ok && returned.data.size() == 40, "runt");
      INJECT_OVERSIZE: check(returned.fcs_ok && returned.data.size() == 1600, "oversize");
      default: ;
    endcase
  end

  // short preambles and a gap of one byte
  u_ring.u_phy_p.gap_bytes = 1;
  foreach (indices[i]) begin
    frame = build_frame(header(), datagrams);
    u_ring.u_phy_p.preamble_bytes = i;
    u_ring.u_phy_p.send(frame);
  end
  u_main.flush();
  u_ring.u_phy_p.wait_idle();
  #100;
  check(u_main.received[0].size() == indices.size(), $sformatf("%0d of %0d frames with short preambles",
                                                               u_main.received[0].size(), indices.size()));
  foreach (indices[i]) begin
    void'(u_main.received[0].try_get(returned));
    if (returned == null) break;
    check(returned.fcs_ok && returned.data == frame.data && returned.preamble_length == i,
          $sformatf("frame with %0d preamble bytes", i));
    if (i > 0) check(returned.gap_bytes == 1, $sformatf("gap before frame %0d is %0d bytes", i, returned.gap_bytes));
  end
  u_ring.u_phy_p.gap_bytes = IFG_BYTES;
  u_ring.u_phy_p.preamble_bytes = PREAMBLE_BYTES - 1;

  // the PHY flags a bad frame from the block, and the nodes pass it on with a bad FCS
  u_ring.u_phy_p.strict = 1'b0;
  violations = u_ring.u_phy_p.violations;
  frame = build_frame(header(), datagrams);
  frame.inject = INJECT_BAD_FCS;
  exchange(0, 1, frame, returned, sent_at);
  check(u_ring.u_phy_p.violations == violations + 1, "PHY missed a bad FCS from the block");
  check(returned != null && !returned.fcs_ok && returned.hop() == 0, "damaged frame not passed on unprocessed");
  #2000;
  check(node(1).error_counters() == 24'h000001, "node 1 did not count the bad frame");

  // and a gap below twelve bytes
  violations = u_ring.u_phy_p.violations;
  frame = build_frame(header(), datagrams);
  fork
    u_main.send(0, frame, sent_at);
    begin
      @(negedge tx_en[0]);
      u_main.idle[0] = 20;
      u_main.send(0, frame, sent_at, 0.0, 4);
    end
  join
  #2000;
  check(u_ring.u_phy_p.violations == violations + 1, "PHY missed a short gap");
  u_ring.u_phy_p.strict = 1'b1;
  settle_ring();
endtask
