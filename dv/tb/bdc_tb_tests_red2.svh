// a second break while broken, in the other orders of breaks and repairs.
// The first repair comes once the nodes between the breaks are isolated.
// Whatever the order, each repair must heal, the remaining break must be
// found as a new one, and the last repair must bring the ring back whole.
task automatic test_break_order(int unsigned first, int unsigned second, int unsigned first_repaired,
                                int unsigned stream);
  bdc_model_random random;
  real healed[RINGS];
  random = new(run_seed, stream);
  healed = '{-1.0, -1.0};
  red_start(6, 40_000, 40_000, 1'b0);
  red_measure();
  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring_index = r;
    fork
      begin
        bdc_ref_ring ring;
        real delay;
        real healed_at;
        red_cost_t cost;
        longint unsigned first_cycle;
        int unsigned last_repaired;
        ring = model.rings[ring_index];
        last_repaired = first_repaired == first ? second : first;

        // two breaks four cycles apart
        first_cycle = cycle_at(ring_index, $realtime) + 2;
        wait_system(ring.boundary(first_cycle) + longint'(random.below(ring.fast_ns)));
        red_break(ring_index, first);
        wait_system(ring.boundary(first_cycle + 4) + longint'(random.below(ring.fast_ns)));
        red_break(ring_index, second);
        wait_system(ring.boundary(first_cycle + 8) + longint'(random.below(ring.fast_ns)));
        delay = red_position_delay(ring_index, red_breaks[ring_index][0], first);
        check(delay <= 2.0, $sformatf("ring %0d: first position after %0.2f cycles", ring_index, delay));
        red_wait_isolated(ring_index, first, second);
        wait_system(ring.boundary(cycle_at(ring_index, $realtime) + 1) + longint'(random.below(ring.fast_ns)));

        // repairs; the first joins its break and leaves the ring broken at
        // the other ("Interface", Redundancy)
        red_heal(ring_index, first_repaired, 20.0 * real'(ring.fast_ns), healed_at, 1'b0);
        wait_system(ring.boundary(cycle_at(ring_index, $realtime) + 6) + longint'(random.below(ring.fast_ns)));
        red_heal(ring_index, last_repaired, 30.0 * real'(ring.fast_ns), healed_at);
        healed[ring_index] = healed_at;
        wait_system(ring.boundary(cycle_at(ring_index, $realtime) + 6));
        if (healed_at >= 0.0)
          check(red_heal_losses(ring_index, cycle_at(ring_index, healed_at) + 1, cycle_at(ring_index, $realtime) - 2)
                == 0, $sformatf("ring %0d: cycles lost after the last repair", ring_index));
        cost = red_cost(ring_index, first_cycle - 1, first_cycle, cycle_at(ring_index, $realtime) - 2);
        check(cost.passed_good == 0, $sformatf("ring %0d: flagged frames passed as good", ring_index));
        red_done[ring_index] = 1'b1;
      end
    join_none
  end
  wait (red_done[0] && red_done[1]);
  red_stop();
  red_summary();
  for (int unsigned r = 0; r < RINGS; r++) red_final(r, 2, 2, 1'b1, healed[r]);
endtask

`BDC_TB_TEST("break_order_24_42", test_break_order(2, 4, 4, 990))
`BDC_TB_TEST("break_order_42_24", test_break_order(4, 2, 2, 991))
`BDC_TB_TEST("break_order_42_42", test_break_order(4, 2, 4, 992))
