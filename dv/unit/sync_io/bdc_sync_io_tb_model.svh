// sync output model, one sample per core cycle

typedef struct {
  longint rise;
  longint fall;
  longint width;
  bit     fresh;
  bit     seen;
} model_pulse_t;

longint ring_start_ns[RINGS];
longint ring_fast_ns[RINGS];
longint ring_multiple[RINGS];
bit ring_seen[RINGS];

longint next_boundary[SYNC_LINES];
bit slow_mode[SYNC_LINES];
model_pulse_t pending[SYNC_LINES][$];
bit model_high[SYNC_LINES];
longint model_fall[SYNC_LINES];
longint model_width[SYNC_LINES];
longint relax_until[SYNC_LINES];
longint walk_ns[SYNC_LINES];
longint edge_at[SYNC_LINES][4];
bit relaxed[SYNC_LINES];
bit anchor_wait[SYNC_LINES];
int anchors_seen;
bit holding[SYNC_LINES];
int grids_taken;
int pulses_dropped;

// expected value of each output at the next posedges, with don't care
bit expect_value[SYNC_LINES][4];
bit expect_free[SYNC_LINES][4];

// observed pulses, for the width check of the step phase
longint high_cycles[SYNC_LINES];
bit width_check;
longint width_fixed[SYNC_LINES];
int pulses_seen[SYNC_LINES];
int edges_checked;
real rise_lag_min;
real rise_lag_max;
longint relaxed_cycles;

function automatic longint boundary(int ring, longint n);
  return ring_start_ns[ring] + n * ring_fast_ns[ring];
endfunction

function automatic void model_reset_output(int line);
  pending[line].delete();
  model_high[line] = 1'b0;
  relaxed[line] = 1'b0;
  relax_until[line] = 0;
  anchor_wait[line] = 1'b0;
  high_cycles[line] = 0;
  holding[line] = 1'b0;
endfunction

function automatic void relax(int line, longint until_ns);
  if (!relaxed[line] || until_ns > relax_until[line]) relax_until[line] = until_ns;
  relaxed[line] = 1'b1;
endfunction

// first boundary whose mark is ahead of the time at the start
function automatic void model_start_ring(int ring, longint now_ns);
  longint n;
  n = 0;
  if (now_ns + MarkNs >= ring_start_ns[ring]) begin
    n = (now_ns + MarkNs - ring_start_ns[ring]) / ring_fast_ns[ring];
    while (boundary(ring, n) - MarkNs <= now_ns) n++;
  end
  for (int i = 0; i < SYNC_PER_RING; i++) begin
    int line = ring * SYNC_PER_RING + i;
    next_boundary[line] = n;
    model_reset_output(line);
    walk_ns[line] = now_ns;
  end
endfunction

// The walk starts again at the boundary that the scheduler found after a
// step, and the pulses of the step cycle that have not risen are dropped.
function automatic void model_grid(int ring, longint grid_at, longint now_ns);
  for (int i = 0; i < SYNC_PER_RING; i++) begin
    int line = ring * SYNC_PER_RING + i;
    foreach (pending[line][j]) begin
      // the unit takes the grid a cycle after a rise that is due as it comes
      if (pending[line][j].rise <= now_ns + 16) begin
        relax(line, pending[line][j].fall + 16);
      end
      pulses_dropped++;
    end
    pending[line].delete();
    holding[line] = 1'b0;
    next_boundary[line] = (grid_at - ring_start_ns[ring]) / ring_fast_ns[ring];
    walk_ns[line] = now_ns;
  end
  grids_taken++;
endfunction

// one output, for the sample that the unit decides on two edges later
function automatic void model_sync_step(int line, longint now_ns, longint previous_ns, bit stepped,
                                        bit running, bdc_sync_out_ctrl_t settings, int slot);
  int     ring;
  int     marks;
  longint length;
  longint mark;
  bit     pulse;
  bit     fall_now;
  bit     rise_now;
  bit     clean;
  longint late;
  ring = line / SYNC_PER_RING;
  edge_at[line][slot] = -1;

  if (!running) begin
    model_reset_output(line);
    expect_value[line][slot] = 1'b0;
    expect_free[line][slot]  = 1'b0;
    return;
  end

  // boundaries reached by this sample
  // a step moves the walk of the unit with the time
  if (stepped) begin
    walk_ns[line] = now_ns + ((walk_ns[line] > previous_ns) ? walk_ns[line] - previous_ns : 0);
  end
  // no boundary is taken from a step until the scheduler's grid comes
  if (stepped) holding[line] = 1'b1;
  marks = 0;
  while (!holding[line] && boundary(
      ring, next_boundary[line]
  ) - MarkNs <= now_ns) begin
    mark  = boundary(ring, next_boundary[line]);
    clean = !stepped && previous_ns < mark - MarkNs && walk_ns[line] <= now_ns;
    if (!clean) walk_ns[line] = ((walk_ns[line] > now_ns) ? walk_ns[line] : now_ns) + CatchUpNs;
    if (next_boundary[line] % ring_multiple[ring] == 0) slow_mode[line] = settings.slow;
    length = slow_mode[line] ? ring_fast_ns[ring] * ring_multiple[ring] : ring_fast_ns[ring];
    pulse = settings.enable && settings.width_ns != 0 && longint'(settings.phase_ns) < length &&
        (!slow_mode[line] || next_boundary[line] % ring_multiple[ring] == 0);
    if (pulse) begin
      model_pulse_t item;
      item.rise  = mark + longint'(settings.phase_ns);
      item.fall  = item.rise + longint'(settings.width_ns);
      item.width = longint'(settings.width_ns);
      // a boundary taken late is prepared by the unit some cycles later
      item.fresh = clean || item.rise >= walk_ns[line] + 64;
      item.seen  = 1'b0;
      pending[line].push_back(item);
    end
    next_boundary[line]++;
    marks++;
  end

  // a step makes every rise that it passes stale
  if (stepped) begin
    foreach (pending[line][i]) begin
      if (pending[line][i].rise <= now_ns) pending[line][i].fresh = 1'b0;
    end
    if (model_high[line]) begin
      relax(line, now_ns + (model_fall[line] - previous_ns) + 24);
      model_high[line] = 1'b0;
    end
  end

  fall_now = model_high[line] && now_ns >= model_fall[line];
  rise_now = 1'b0;
  while (pending[line].size() > 0 && now_ns >= pending[line][0].rise) begin
    model_pulse_t head;
    head = pending[line].pop_front();
    if (head.fresh && head.seen && !stepped) begin
      rise_now = 1'b1;
      model_high[line] = 1'b1;
      model_fall[line] = head.fall;
      model_width[line] = head.width;
      edge_at[line][slot] = head.rise;
    end else if (now_ns < head.fall) begin
      // a rise passed by a step inside its pulse is still sent, at full width
      late = (walk_ns[line] > now_ns) ? walk_ns[line] : now_ns;
      relax(line, late + head.width + 2 * CatchUpNs + 64);
      // unless the unit may reach it only after its fall, while catching up
      if (late + 2 * CatchUpNs + 64 < head.fall) anchor_wait[line] = 1'b1;
    end else begin
      late = (walk_ns[line] > now_ns) ? walk_ns[line] : now_ns;
      relax(line, late + 2 * CatchUpNs + 64);
    end
  end
  foreach (pending[line][i]) pending[line][i].seen = 1'b1;
  if (!rise_now && fall_now) begin
    model_high[line] = 1'b0;
    edge_at[line][slot] = model_fall[line];
  end

  if (relaxed[line] && now_ns >= relax_until[line] && !model_high[line]) begin
    relaxed[line] = 1'b0;
    if (anchor_wait[line])
      fail($sformatf("sync_out[%0d] sent no pulse for a rise passed by a step", line));
    anchor_wait[line] = 1'b0;
  end
  expect_value[line][slot] = model_high[line];
  expect_free[line][slot]  = relaxed[line];
endfunction

// latch model: the two-stage synchronizer and the records

typedef struct {
  bit     rise_valid;
  bit     fall_valid;
  bit     rise_missed;
  bit     fall_missed;
  longint rise_ns;
  longint fall_ns;
} model_record_t;

bit stage_one[SYNC_LINES];
bit stage_two[SYNC_LINES];
bit level_seen[SYNC_LINES];
int settle;
model_record_t record[SYNC_LINES];
int edges_recorded;
int edges_missed;
int clears_with_edge;
int latch_events;
real latch_lead_min;
real latch_lead_max;

function automatic void latch_model_reset();
  settle = 0;
  foreach (record[k]) begin
    record[k] = '{default: 0};
    stage_one[k] = 1'b0;
    stage_two[k] = 1'b0;
    level_seen[k] = 1'b0;
  end
endfunction

// one rising clock edge: pins as sampled by it, settings and clears of the
// cycle before it, and the time of the edge two edges back
function automatic bit latch_model_edge(logic [SYNC_LINES-1:0] pins, bdc_sync_io_ctrl_t settings,
                                        longint first_sample_ns);
  bit any;
  any = 1'b0;
  for (int k = 0; k < SYNC_LINES; k++) begin
    bit rise_edge;
    bit fall_edge;
    bit take_rise;
    bit take_fall;
    rise_edge = settle == 3 && stage_two[k] && !level_seen[k];
    fall_edge = settle == 3 && !stage_two[k] && level_seen[k];
    take_rise = settings.latch_rise[k] && rise_edge &&
        (!record[k].rise_valid || settings.latch_clear[k][0]);
    take_fall = settings.latch_fall[k] && fall_edge &&
        (!record[k].fall_valid || settings.latch_clear[k][1]);
    if ((rise_edge || fall_edge) && settings.latch_clear[k] != 0) clears_with_edge++;
    if (settings.latch_rise[k] && rise_edge && !take_rise) begin
      record[k].rise_missed = 1'b1;
      edges_missed++;
    end else if (settings.latch_clear[k][2]) record[k].rise_missed = 1'b0;
    if (settings.latch_fall[k] && fall_edge && !take_fall) begin
      record[k].fall_missed = 1'b1;
      edges_missed++;
    end else if (settings.latch_clear[k][3]) record[k].fall_missed = 1'b0;
    if (take_rise) begin
      record[k].rise_valid = 1'b1;
      record[k].rise_ns = first_sample_ns;
      edges_recorded++;
    end else if (settings.latch_clear[k][0]) record[k].rise_valid = 1'b0;
    if (take_fall) begin
      record[k].fall_valid = 1'b1;
      record[k].fall_ns = first_sample_ns;
      edges_recorded++;
    end else if (settings.latch_clear[k][1]) record[k].fall_valid = 1'b0;
    any |= take_rise || take_fall;
    level_seen[k] = stage_two[k];
    stage_two[k]  = stage_one[k];
    stage_one[k]  = pins[k];
  end
  if (settle != 3) settle++;
  return any;
endfunction
