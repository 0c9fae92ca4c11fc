  // directed hooks, consumed at the next edge
  bit     force_commit[Rings];
  bit     force_swap_point[Rings];
  bit     force_input_swap[Rings];
  bit     hold_w;
  bit     timers_enabled;
  bit     in_reset;
  bit     first_cycle_access;
  logic   last_output_bank[Rings];
  logic   last_input_bank[Rings];
  int     commit_at[Rings];
  int     builder_line[Rings];

  function automatic bit any_ready();
    bit ready;
    ready = awready || wready || arready;
    for (int r = 0; r < Rings; r++) begin
      ready |= builder_req_ready[r] || return_req_ready[r] || status_ready[r] ||
          input_swap_ready[r];
    end
    return ready;
  endfunction

  task automatic first_transfer(input string channel);
    if (!first_accept_seen) begin
      first_accept_seen = 1;
      if (release_edges > longint'(FirstTransferEdges)) begin
        fail($sformatf("first %s transfer at edge %0d after reset, later than %0d", channel,
                       release_edges, FirstTransferEdges));
      end
    end
  endtask

  task automatic return_traffic(input int r);
    bdc_image_req_t request;
    int             roll;
    request = '0;
    request.line = IMAGE_LINE_W'(draw(7, Lines));
    roll = int'(draw(7, 100));
    if (fill_lines[r] != 0) begin
      request.write = 1'b1;
      request.line = IMAGE_LINE_W'(fill_next[r]);
      request.wdata = draw_line(7);
      request.strobe = 16'hffff;
      fill_next[r]++;
      fill_lines[r]--;
    end else if (roll < 35) begin
      request.write = 1'b0;
    end else begin
      request.write = 1'b1;
      if (roll < 45) begin
        // zero fill of a lost frame's area
        request.wdata = '0;
        request.strobe = 16'(draw(7, 32'h1_0000)) | 16'h0001;
      end else begin
        request.wdata = draw_line(7);
        request.strobe = chance(7, 40) ? 16'hffff : 16'(draw(7, 32'h1_0000));
      end
    end
    return_req[r] <= request;
  endtask

  // a write beat reaches the back bank once its burst has been accepted
  task automatic apply_beat(input burst_t b, input int n);
    for (int lane = 0; lane < 16; lane++) begin
      if (b.beat_strobe[n][lane] && b.beat_lanes[n][lane]) begin
        out_back[b.ring][int'({b.beat_addr[n][13:4], 4'h0})+lane] = b.beat_data[n][lane*8+:8];
      end
    end
  endtask

  always @(posedge clk) begin : cycle_block
    cycle++;
    if (!rst_n) begin
      if (awready || wready || arready || bvalid || rvalid) begin
        fail("AXI ready or valid high while the core is in reset");
      end
      for (int r = 0; r < Rings; r++) begin
        if (builder_req_ready[r] || return_req_ready[r] || status_ready[r] ||
            input_swap_ready[r] || builder_rsp_valid[r] || return_rsp_valid[r]) begin
          fail("image ready or response high in reset");
        end
      end
      if (!in_reset) begin
        in_reset = 1;
        clear_traffic();
      end
      drive_idle();
      first_cycle_access = 0;
      release_edges = 0;
      first_accept_seen = 0;
      for (int r = 0; r < Rings; r++) begin
        last_output_bank[r] = 1'b0;
        last_input_bank[r] = 1'b0;
      end
    end else begin
      bit first_edge;
      first_edge = in_reset;
      in_reset = 0;
      release_edges++;
      if (first_edge && first_cycle_access) first_cycle_tries++;
      if (release_edges <= 1024 && any_ready()) begin
        fail($sformatf("ready at edge %0d after reset, before the images were cleared",
                       release_edges));
      end

      // swap points and completions of the last edge become due
      for (int r = 0; r < Rings; r++) begin
        if (out_due_next[r]) begin
          out_due_next[r] = 0;
          out_due[r] = 1;
          out_due_cycle[r] = cycle;
        end
        if (in_due_next[r]) begin
          in_due_next[r] = 0;
          in_due[r] = 1;
        end
      end

      // swaps seen through the bank flags and the counters
      for (int r = 0; r < Rings; r++) begin
        if (output_bank[r] !== last_output_bank[r]) begin
          output_swapped(r);
          last_output_bank[r] = output_bank[r];
        end
        if (input_bank[r] !== last_input_bank[r]) begin
          input_swapped(r);
          last_input_bank[r] = input_bank[r];
        end
        if (input_swaps[r] !== swaps_history[r][version[r]%History]) begin
          fail($sformatf("ring %0d INPUT_SWAPS %0d, model %0d", r, input_swaps[r],
                         swaps_history[r][version[r]%History]));
        end
        if (input_cycle[r] !== cycle_history[r][version[r]%History]) begin
          fail($sformatf("ring %0d STATUS_CYCLE %0d, model %0d", r, input_cycle[r],
                         cycle_history[r][version[r]%History]));
        end
        pending_seen[r] = model_commit[r] || out_due[r];
        if (commit_pending[r] !== pending_seen[r]) begin
          fail($sformatf("ring %0d COMMIT_PENDING %0b, model %0b", r, commit_pending[r],
                         pending_seen[r]));
        end
        if (pending_last[r] && !pending_seen[r]) pending_fall[r] = cycle;
        pending_last[r] = pending_seen[r];
        commit_taken[r] = 0;
      end

      // swap points, commits and cycle completions sampled at this edge
      for (int r = 0; r < Rings; r++) begin
        // a commit while one is pending has no further effect
        if (output_swap_valid[r] && model_commit[r]) begin
          out_due_next[r] = 1;
          model_commit[r] = 0;
          if (output_copy_busy[r]) swaps_waiting_copy++;
          foreach (written[i]) begin
            if (written[i].output_image && written[i].ring == r &&
                written[i].accept_cycle >= 0 && written[i].beats_done <= written[i].len) begin
              swaps_mid_burst++;
              break;
            end
          end
        end else begin
          if (output_swap_valid[r]) swaps_skipped++;
          if (commit[r] && !model_commit[r] && !out_due[r]) begin
            model_commit[r] = 1;
            commit_taken[r] = 1;
          end
        end
        if (input_swap_valid[r] && input_swap_ready[r]) begin
          in_due_next[r] = 1;
          in_due_number[r] = input_swap[r].cycle;
          if (input_copy_busy[r]) swaps_waiting_copy++;
        end
      end

      // write address
      if (awvalid && awready) begin
        burst_t b;
        b = aw_queue.pop_front();
        b.accept_cycle = cycle;
        writes_open++;
        first_transfer("write address");
        // An output write taken after the commit and up to the swap is
        // refused. One taken in the commit's own cycle may go either way, and
        // its beats are applied once its response tells which.
        if (b.output_image && b.resp == 2'b00) begin
          if (pending_seen[b.ring]) begin
            b.refused = 1;
            b.resp = 2'b10;
            refused_writes++;
          end else if (commit_taken[b.ring]) begin
            b.either = 1;
            either_open[b.ring]++;
          end else if (cycle == pending_fall[b.ring]) begin
            writes_after_swap++;
          end
        end
        if (b.resp == 2'b00) begin
          for (int n = 0; n <= b.len; n++) flux[b.ring][int'(b.beat_addr[n][13:4])]++;
          // beats that came ahead of their address land now
          if (!b.either) for (int n = 0; n < b.beats_done; n++) apply_beat(b, n);
        end
        b_queue.push_back(b);
        awvalid <= 1'b0;
      end
      if ((!awvalid || awready) && aw_queue.size() > 0 &&
          (chance(3, traffic_percent) || first_edge)) begin
        awid <= aw_queue[0].id[3:0];
        awaddr <= aw_queue[0].addr;
        awlen <= 8'(aw_queue[0].len);
        awsize <= 3'(aw_queue[0].size);
        awburst <= 2'(aw_queue[0].kind);
        awvalid <= 1'b1;
      end

      // write data
      if (wvalid && wready) begin
        burst_t b;
        b = w_queue[0];
        first_transfer("write data");
        if (b.resp == 2'b00 && b.accept_cycle >= 0 && !b.either) apply_beat(b, w_beat);
        b.beats_done++;
        w_beat++;
        if (w_beat > b.len) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end
        wvalid <= 1'b0;
      end
      if ((!wvalid || wready) && w_queue.size() > 0 && !hold_w && chance(4, traffic_percent)) begin
        wdata <= w_queue[0].beat_data[w_beat];
        wstrb <= w_queue[0].beat_strobe[w_beat];
        wlast <= w_beat == w_queue[0].len;
        wvalid <= 1'b1;
      end

      // write response, in the order the bursts were accepted
      if (bvalid && bready) begin
        burst_t b;
        if (b_queue.size() == 0) begin
          fail("write response without a burst");
        end else begin
          logic [1:0] expected_resp;
          b = b_queue.pop_front();
          expected_resp = b.resp;
          if (b.either && bresp === 2'b10) expected_resp = 2'b10;
          if (bid !== b.id[3:0] || bresp !== expected_resp) begin
            fail($sformatf("write response id %0d resp %0d, expected id %0d resp %0d at 0x%h",
                           bid, bresp, b.id, expected_resp, b.addr));
          end
          if (b.beats_done <= b.len) fail("write response before the last beat");
          if (b.resp == 2'b00) begin
            for (int n = 0; n <= b.len; n++) begin
              flux[b.ring][int'(b.beat_addr[n][13:4])]--;
              flux_end[b.ring][int'(b.beat_addr[n][13:4])] = cycle;
            end
          end
          if (b.either) begin
            either_open[b.ring]--;
            b.either = 0;
            if (bresp === 2'b00) begin
              either_written++;
              for (int n = 0; n <= b.len; n++) apply_beat(b, n);
            end else begin
              either_refused++;
              b.refused = 1;
              b.resp = 2'b10;
            end
          end
          if (written.size() > 0 && written[0] == b) void'(written.pop_front());
          else fail("write bursts answered out of order");
          writes_open--;
        end
      end
      bready <= chance(8, 100 - backpressure_percent);

      // read address
      if (arvalid && arready) begin
        burst_t b;
        b = ar_queue.pop_front();
        b.accept_cycle = cycle;
        b.version = version[b.ring];
        reads_open++;
        first_transfer("read address");
        // a read taken while its swap is due is served after that swap
        if (b.output_image && pending_seen[b.ring]) pending_reads++;
        if (b.output_image && out_due[b.ring]) late_reads++;
        if (b.input_image && in_due[b.ring]) begin
          b.version = version[b.ring] + 1;
          late_reads++;
        end
        r_queue.push_back(b);
        arvalid <= 1'b0;
      end
      if ((!arvalid || arready) && ar_queue.size() > 0 &&
          (chance(9, traffic_percent) || first_edge)) begin
        arid <= ar_queue[0].id[3:0];
        araddr <= ar_queue[0].addr;
        arlen <= 8'(ar_queue[0].len);
        arsize <= 3'(ar_queue[0].size);
        arburst <= 2'(ar_queue[0].kind);
        arvalid <= 1'b1;
      end

      // read data: one burst at a time, each beat against the model
      if (rvalid && rready) begin
        if (r_queue.size() == 0) begin
          fail("read data without a burst");
        end else begin
          burst_t       b;
          logic [15:0]  offset;
          logic [127:0] expected;
          int           line;
          int           slot_version;
          bit           compare;
          b = r_queue[0];
          offset = b.beat_addr[r_beat][15:0];
          compare = 1;
          expected = '0;
          if (rid !== b.id[3:0] || rresp !== b.beat_resp[r_beat] || rlast !== (r_beat == b.len))
              begin
            fail($sformatf("read beat %0d of 0x%h: id %0d resp %0d last %0b, expected %0d %0d %0b",
                           r_beat, b.addr, rid, rresp, rlast, b.id, b.beat_resp[r_beat],
                           r_beat == b.len));
          end
          if (b.beat_resp[r_beat] != 2'b00) begin
            if (rdata !== '0) fail($sformatf("error beat of 0x%h carries data", b.addr));
            compare = 0;
          end else if (offset < 16'h4000) begin
            line = int'(offset[13:4]);
            if (flux[b.ring][line] > 0 || flux_end[b.ring][line] >= b.accept_cycle) begin
              compare = 0;
              skipped_beats++;
            end else begin
              expected = model_line(out_back[b.ring], line);
            end
          end else begin
            if (version[b.ring] - b.version >= History - 1) begin
              fail("read burst outlived the model's history");
            end
            slot_version = b.version % History;
            if (offset < 16'h8000) begin
              expected = model_line(in_history[b.ring][slot_version], int'(offset[13:4]));
            end else begin
              expected = status_line(b.ring, slot_version, int'(offset[8:4]));
              status_checks++;
            end
          end
          if (compare) begin
            checked_beats++;
            for (int lane = 0; lane < 16; lane++) begin
              if (b.beat_lanes[r_beat][lane] && rdata[lane*8+:8] !== expected[lane*8+:8]) begin
                fail($sformatf("read 0x%h beat %0d lane %0d: 0x%h, model 0x%h", b.addr, r_beat,
                               lane, rdata[lane*8+:8], expected[lane*8+:8]));
                break;
              end
            end
          end
          r_beat++;
          if (r_beat > b.len) begin
            void'(r_queue.pop_front());
            r_beat = 0;
            reads_open--;
          end
        end
      end
      rready <= chance(10, 100 - backpressure_percent);

      // frame builder and return processor of each ring
      for (int r = 0; r < Rings; r++) begin
        // builder wait outside swaps, latency and copy length
        if (builder_req_valid[r] && !builder_req_ready[r] && !out_due[r] && (&image_ready)) begin
          builder_wait[r]++;
          if (builder_wait[r] > builder_wait_max) builder_wait_max = builder_wait[r];
        end else begin
          builder_wait[r] = 0;
        end
        if (builder_rsp_valid[r] && builder_sent[r].size() != 0) begin
          longint latency;
          latency = cycle - builder_sent[r].pop_front();
          if (latency > builder_latency_max) builder_latency_max = latency;
        end
        copy_run[0][r] = output_copy_busy[r] ? copy_run[0][r] + 1 : 0;
        copy_run[1][r] = input_copy_busy[r] ? copy_run[1][r] + 1 : 0;
        for (int image = 0; image < 2; image++) begin
          if (copy_run[image][r] > copy_cycles_max) copy_cycles_max = copy_run[image][r];
        end

        if (builder_rsp_valid[r]) begin
          if (builder_expect[r].size() == 0) begin
            fail("builder response without a request");
          end else begin
            logic [127:0] expected;
            expected = builder_expect[r].pop_front();
            builder_checks++;
            if (builder_rsp[r].rdata !== expected) begin
              fail($sformatf("ring %0d builder line 0x%h, model 0x%h", r, builder_rsp[r].rdata,
                             expected));
            end
          end
        end
        if (builder_req_valid[r] && builder_req_ready[r]) begin
          first_transfer("builder");
          if (out_due[r]) fail($sformatf("ring %0d builder read taken while the swap is due", r));
          builder_expect[r].push_back(model_line(out_front[r], int'(builder_req[r].line)));
          builder_sent[r].push_back(cycle);
          builder_req_valid[r] <= 1'b0;
        end
        if (!builder_req_valid[r] || builder_req_ready[r]) begin
          if (builder_sweep[r] != 0 || chance(11, builder_percent) ||
              (first_edge && first_cycle_access)) begin
            bdc_image_req_t request;
            request = '0;
            if (builder_sweep[r] != 0) begin
              builder_line[r] = Lines - builder_sweep[r];
              builder_sweep[r]--;
            end else if (chance(11, 70)) begin
              builder_line[r] = (builder_line[r] + 1) % Lines;
            end else begin
              builder_line[r] = int'(draw(11, Lines));
            end
            request.line = IMAGE_LINE_W'(builder_line[r]);
            builder_req[r] <= request;
            builder_req_valid[r] <= 1'b1;
          end
        end

        if (return_rsp_valid[r]) begin
          if (return_expect[r].size() == 0) begin
            fail("return processor response without a request");
          end else begin
            logic [127:0] expected;
            expected = return_expect[r].pop_front();
            return_checks++;
            if (return_sent[r].size() != 0) begin
              longint latency;
              latency = cycle - return_sent[r].pop_front();
              if (latency > return_latency_max) return_latency_max = latency;
              if (latency > ReturnLatencyBound) begin
                fail($sformatf("ring %0d input back read took %0d cycles", r, latency));
              end
            end
            if (return_rsp[r].rdata !== expected) begin
              fail($sformatf("ring %0d input back line 0x%h, model 0x%h", r,
                             return_rsp[r].rdata, expected));
            end
          end
        end
        if (return_req_valid[r] && return_req_ready[r]) begin
          int line;
          line = int'(return_req[r].line);
          first_transfer("return processor");
          if (in_due[r]) fail($sformatf("ring %0d return access taken while the swap is due", r));
          if (input_copy_busy[r]) accesses_during_copy++;
          if (return_req[r].write) begin
            for (int lane = 0; lane < 16; lane++) begin
              if (return_req[r].strobe[lane]) in_back[r][line*16+lane] = return_req[r].wdata[lane*8+:8];
            end
          end else begin
            return_expect[r].push_back(model_line(in_back[r], line));
            return_sent[r].push_back(cycle);
          end
          return_req_valid[r] <= 1'b0;
        end
        if (!return_req_valid[r] || return_req_ready[r]) begin
          if (chance(12, return_percent) || fill_lines[r] != 0 ||
              (first_edge && first_cycle_access)) begin
            return_traffic(r);
            return_req_valid[r] <= 1'b1;
          end
        end

        if (status_valid[r] && status_ready[r]) begin
          if (in_due[r]) fail($sformatf("ring %0d status write taken while the swap is due", r));
          status_back[r][status_slot[r]] = 16'(status_word[r]);
          status_valid[r] <= 1'b0;
        end
        if ((!status_valid[r] || status_ready[r]) && chance(13, return_percent / 4)) begin
          status_slot[r] <= SLOT_W'(draw(13, Slots));
          status_word[r] <= bdc_frame_status_t'({16'h0, 16'(draw(13, 32'h1_0000))});
          status_valid[r] <= 1'b1;
        end

        if (out_req_valid[r] && out_req_ready[r] && output_copy_busy[r]) accesses_during_copy++;

        // Swap points, commits and cycle completions. A swap point waits
        // while a write of the commit cycle is unanswered, because the model
        // learns its outcome only from the response.
        output_swap_valid[r] <= 1'b0;
        commit[r] <= 1'b0;
        if (force_swap_point[r] && either_open[r] == 0) begin
          force_swap_point[r] = 0;
          output_swap_valid[r] <= 1'b1;
        end
        if (force_commit[r]) begin
          force_commit[r] = 0;
          commit[r] <= 1'b1;
        end
        if (timers_enabled && either_open[r] == 0) begin
          swap_timer[r]--;
          if (swap_timer[r] <= 0) begin
            output_swap_valid[r] <= 1'b1;
            swap_timer[r] = swap_min + int'(draw(5, swap_max - swap_min + 1));
            commit_at[r] = chance(5, commit_percent) ? int'(draw(5, swap_timer[r])) : -1;
          end
          if (swap_timer[r] == commit_at[r]) commit[r] <= 1'b1;
        end
        if (input_swap_valid[r] && input_swap_ready[r]) begin
          input_swap_valid[r] <= 1'b0;
        end else if (!input_swap_valid[r] &&
                     (force_input_swap[r] || (timers_enabled && --input_timer[r] <= 0))) begin
          bdc_cycle_event_t event_value;
          force_input_swap[r] = 0;
          input_timer[r] = input_swap_min + int'(draw(6, input_swap_max - input_swap_min + 1));
          event_value = '0;
          event_value.cycle = next_cycle_number[r];
          next_cycle_number[r] += 32'(1 + draw(6, 3));
          input_swap[r] <= event_value;
          input_swap_valid[r] <= 1'b1;
        end
      end

      // random traffic
      if (random_traffic) begin
        if (aw_queue.size() < 3 && chance(14, traffic_percent / 2)) begin
          int region;
          region = pick_region(14);
          queue_write(make_burst(1, int'(draw(14, Rings)), region,
                                 chance(14, long_burst_percent)));
        end
        if (ar_queue.size() < 3 && chance(15, traffic_percent / 2)) begin
          queue_read(make_burst(0, int'(draw(15, Rings)), pick_region(15),
                                chance(15, long_burst_percent)));
        end
      end
    end
  end
