// returns that meet a due input swap

// Every frame reads the nodes' OUTPUT_CYCLE, which the LOG_RW of slot 1
// rewrites each cycle, so no two cycles return the same inputs. A dropped
// return holds its cycle to the deadline while the next cycles' returns
// wait in the buffer of S, and the held cycles then complete and swap one
// after the other, each while returns of the following cycle are ready to
// be written. An image that took a write of the next cycle before its swap
// differs from the model in the area of that write. Reads of 1 KiB of the
// input image, taken slowly, keep the image port busy, so that each swap
// waits for the burst in progress and stays due for up to about a
// microsecond. The image checker sees only the last swap of each run of
// held cycles, so fewer images are compared than cycles complete.
task automatic table_due(int unsigned r, int unsigned nodes);
  set_desc(r, 0, CMD_BC_RD, 32'h0018_0000, nodes, 0, 0, 0, 4);
  set_desc(r, 1, CMD_LOG_RW, 32'h0001_0000, 3 * nodes, 0, 16 * nodes, 16, 16 * nodes);
  set_desc(r, 2, CMD_BC_RD, 32'h0018_0000, nodes, 0, 0, 8, 4);
  set_desc(r, 3, CMD_BC_RD, 32'h0018_0000, nodes, 0, 0, 400, 4);
  set_desc(r, 4, CMD_LOG_RD, 32'h0001_0000, nodes, 0, 0, 408, 16 * nodes);
  set_slot(r, 0, 0, 0, 1);
  set_slot(r, 1, 3_000, 1, 2);
  set_slot(r, 2, 10_000, 3, 2);
  commit_table(r, 1'b0);
  detection_off(r);
endtask

task automatic test_image_due();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  reset_all();
  build_ring(0, 8, 16);
  wait_ready();
  calibrate_time();
  set_ring(0, 40_000, 1, 12_000, 200_000);
  table_due(0, 8);
  hooks[0].plan[3][1] = FAULT_DROP;
  hooks[0].plan[9][2] = FAULT_DROP;
  start_ring(0);
  u_image.ready_percent = 25;
  fork
    begin
      wait (ring_active[0]);
      while (ring_active[0] && !image_port_dead) begin
        bytes_t inputs;
        bit ok;
        image_read(0, IMG_INPUT, 1024, inputs, ok);
        check(ok, "ring 0: image port gave no OKAY read of the input image");
      end
    end
  join_none
  ring_used = '{1'b1, 1'b0};
  last = '{14, 0};
  span = '{560, 0};
  run_rings(last, span);
  summary();
  check_after_drain(1'b1);
  drain_errors();
  compare_errors();
  check_ring_counter(0, R_FRAMES_LOST, 2, "RING_FRAMES_LOST");
  check(cycles_checked[0] >= 4, $sformatf("only %0d cycles checked", cycles_checked[0]));
endtask

`BDC_TB_TEST("image_due", test_image_due())
