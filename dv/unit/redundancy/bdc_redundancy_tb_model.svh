// Reference model of the redundancy manager, from "Interface", Redundancy, and
// "Architecture", Redundancy. It works on whole events, not on cycles, and is
// compared with the design only when the stimulus has settled.

typedef struct {
  bdc_ring_mode_e mode;
  bit [1:0]       open;
  bit [1:0]       link;
  bit             enabled;
  bit             closed;
  bit             position_valid;
  bit             position_from_p;
  int             position;
  bit             returning;
  bit             return_ordered;
  bit             return_held;
  bit             return_allowed;
  int             return_waits;
  bit             abandoned;
  int             abandon_reason;
  int unsigned    breaks;
  int unsigned    heals;
  bit [6:0]       events;
  bit             detect;
  bit             force_broken;
  int             nodes;
  // breaks nearest P and nearest S while broken, and two breaks between them
  bit             near_known;
  int             near;
  bit             far_known;
  int             far;
  bit             split;
} red_model_t;

red_model_t model;
bdc_path_kind_e expected_paths[$];

function automatic void model_reset(int nodes);
  model = '{mode: MODE_NORMAL, default: 0};
  model.detect = 1'b1;
  model.nodes = nodes;
  expected_paths.delete();
endfunction

function automatic void model_clear_split();
  model.near_known = 1'b0;
  model.far_known = 1'b0;
  model.split = 1'b0;
endfunction

// The P copies give the break nearest P and the S copies the one nearest S,
// and a port without link puts it next to that port. While the two differ the
// nodes between are reached by neither copy: the second break counts in
// RED_BREAKS when seen, and its join in RED_HEALS, with the position given to
// the DC engine again ("Architecture", Second break).
function automatic bit model_split_next(bit near_known, int near, bit far_known, int far);
  return near_known && far_known && near < far;
endfunction

function automatic void model_track(bit p_copy = 0, bit s_copy = 0, int value = 0,
                                    bit position_changed = 0);
  bit next;
  if (model.mode != MODE_BROKEN || model.closed || !model.enabled) return;
  if (p_copy) begin
    model.near_known = 1'b1;
    model.near = value;
  end
  if (s_copy) begin
    model.far_known = 1'b1;
    model.far = value;
  end
  if (!model.link[0]) begin
    model.near_known = 1'b1;
    model.near = 0;
  end
  if (!model.link[1]) begin
    model.far_known = 1'b1;
    model.far = model.nodes;
  end
  next = model_split_next(model.near_known, model.near, model.far_known, model.far);
  if (next && !model.split) model.breaks++;
  if (!next && model.split) begin
    model.heals++;
    expected_paths.push_back(PATH_POSITION);
  end else if (position_changed && !next && !model.split) begin
    expected_paths.push_back(PATH_POSITION);
  end
  model.split = next;
endfunction

function automatic bit model_breakable();
  return model.enabled && model.detect && (model.mode != MODE_BROKEN || model.closed);
endfunction

// a port of the block without link gives the position while none is known
// P without link gives segment 0 even after a copy has given a position
function automatic void model_link_position();
  bit changed;
  if (model.mode != MODE_BROKEN || model.closed) begin
    model_track();
    return;
  end
  if (!model.link[0] && !(model.position_valid && model.position == 0)) begin
    changed = 1'b1;
    model.position_valid = 1'b1;
    model.position = 0;
    model.position_from_p = 1'b1;
  end else if (model.link != 2'b11 && !model.position_valid) begin
    changed = 1'b1;
    model.position_valid = 1'b1;
    model.position = model.link[0] ? model.nodes : 0;
    if (!model.link[0]) model.position_from_p = 1'b1;
  end
  model_track(0, 0, 0, changed);
endfunction

function automatic void model_enter_broken();
  // a closed ring is still broken, so only a change of mode is an entry
  if (model.mode != MODE_BROKEN) model.breaks++;
  model_clear_split();
  model.mode = MODE_BROKEN;
  model.closed = 1'b0;
  model.position_valid = 1'b0;
  model.position_from_p = 1'b0;
  model.returning = 1'b0;
  model.return_ordered = 1'b0;
  model.return_held = 1'b0;
  expected_paths.push_back(PATH_BREAK);
endfunction

function automatic void model_enable();
  model_clear_split();
  model.enabled = 1'b1;
  model.abandoned = 1'b0;
  model.abandon_reason = 0;
  model.mode = MODE_NORMAL;
  model.open = model.link;
  model.closed = 1'b0;
  model.position_valid = 1'b0;
  model.position_from_p = 1'b0;
  model.returning = 1'b0;
  model.return_ordered = 1'b0;
  model.return_held = 1'b0;
  if (model.force_broken) model_enter_broken();
  model_link_position();
endfunction

// a port that loses link closes, and one that regains it opens unless the
// ring is broken
function automatic void model_link(int port, bit up);
  if (model.link[port] == up) return;
  model.link[port] = up;
  if (!up) begin
    model.open[port] = 1'b0;
    model.events[EVENT_LINK_DOWN] = 1'b1;
    if (model_breakable()) model_enter_broken();
  end else begin
    model.events[EVENT_LINK_UP] = 1'b1;
    if (model.mode != MODE_BROKEN) model.open[port] = 1'b1;
  end
  model_link_position();
endfunction

// truncated, missing and WKC-short returns always count; the return
// processor's own wrong-port and short-hop reports are only shown
function automatic void model_event(bdc_event_kind_e kind);
  model.events[kind] = 1'b1;
  if (kind inside {EVENT_TRUNCATED, EVENT_MISSING, EVENT_WKC_SHORT} && model_breakable())
    model_enter_broken();
  model_link_position();
endfunction

function automatic void model_seen(bit copy, bit port, int hop, bit forwarded, bit dual,
                                   bit built_broken = 0);
  bit home;
  bit short_hop;
  bit crossed;
  int k;
  home = !forwarded && port == copy;
  short_hop = !forwarded && hop < model.nodes;
  crossed = !forwarded && dual && port != copy && hop == model.nodes;
  if (home) model.events[EVENT_WRONG_PORT] = 1'b1;
  if (short_hop) model.events[EVENT_SHORT_HOP] = 1'b1;
  // a frame built in broken mode may have gone out on one port alone
  if ((home || short_hop) && !dual && !built_broken && model_breakable()) model_enter_broken();
  if (model.mode != MODE_BROKEN) return;
  // Only a P copy home on P or an S copy home on S gives the position, and
  // once a P copy has given it an S copy no longer does ("Architecture",
  // Healing).
  k = copy ? model.nodes - hop : hop;
  if (k < 0) k = 0;
  if (k > model.nodes) k = model.nodes;
  if (home && !model.closed && !(copy && model.position_from_p)) begin
    bit changed;
    changed = !model.position_valid || model.position != k;
    model.position_valid = 1'b1;
    model.position = k;
    if (!copy) model.position_from_p = 1'b1;
    model_track(!copy, copy, k, changed);
  end else if (home && !model.closed) begin
    model_track(!copy, copy, k);
  end
  if (crossed && !model.closed) begin
    model.closed = 1'b1;
    expected_paths.push_back(PATH_CLOSED);
  end
  model_link_position();
endfunction

// a copy as its receive buffer stores it: a P copy home on P or an S copy
// home on S, with F clear, gives the position while broken
function automatic void model_arrival(bit copy, bit port, int hop, bit forwarded);
  int k;
  bit changed;
  if (model.mode != MODE_BROKEN || model.closed || forwarded || port != copy) return;
  k = copy ? model.nodes - hop : hop;
  if (k < 0) k = 0;
  if (k > model.nodes) k = model.nodes;
  if (copy && model.position_from_p) begin
    model_track(1'b0, 1'b1, k);
  end else begin
    changed = !model.position_valid || model.position != k;
    model.position_valid = 1'b1;
    model.position = k;
    if (!copy) model.position_from_p = 1'b1;
    model_track(!copy, copy, k, changed);
  end
  model_link_position();
endfunction

function automatic void model_force(bit value);
  model.force_broken = value;
  if (value && model.enabled && model.mode != MODE_BROKEN) model_enter_broken();
  model_link_position();
endfunction

function automatic void model_return_command();
  if (model.mode != MODE_REVERSED) return;
  if (!model.returning) expected_paths.push_back(PATH_RETURN_PREPARE);
  model.returning = 1'b1;
  model.return_ordered = 1'b1;
endfunction

// the idle time before every boundary covers the path difference
function automatic void model_return_allowed(bit allowed);
  model.return_allowed = allowed;
  if (model.mode != MODE_REVERSED || !allowed) return;
  if (!model.returning) expected_paths.push_back(PATH_RETURN_PREPARE);
  model.returning = 1'b1;
endfunction

// a port at the healed segment reports closed after the switch
function automatic void model_open_failed();
  model.events[EVENT_WRONG_PORT] = 1'b1;
  if (model_breakable()) model_enter_broken();
  model_link_position();
endfunction

function automatic void model_hold_done();
  if (model.mode == MODE_REVERSED && model.returning) model.return_held = 1'b1;
endfunction

// a fast-cycle boundary has passed; a return by itself that has waited a slow
// cycle of boundaries since its HOLD answer takes place as an ordered one
function automatic void model_boundary();
  if (model.mode == MODE_REVERSED && model.returning && model.return_held &&
      !model.return_ordered) begin
    model.return_waits++;
    if (model.return_waits >= SlowMultiple) model.return_ordered = 1'b1;
  end else begin
    model.return_waits = 0;
  end
  if (model.mode == MODE_BROKEN && model.closed && !model.force_broken) begin
    model_clear_split();
    model.mode = MODE_NORMAL;
    model.closed = 1'b0;
    model.position_valid = 1'b0;
    model.position_from_p = 1'b0;
    model.heals++;
  end else if (model.mode == MODE_REVERSED && model.returning && model.return_held &&
               (model.return_ordered || model.return_allowed)) begin
    model.mode = MODE_NORMAL;
    model.returning = 1'b0;
    model.return_ordered = 1'b0;
    model.return_held = 1'b0;
    expected_paths.push_back(PATH_RETURN_DONE);
  end
endfunction

// a healing decision clears the last abandoned one
function automatic void model_decided(bit reversed);
  model.abandoned = 1'b0;
  model.abandon_reason = 0;
  expected_paths.push_back(reversed ? PATH_HEAL_REVERSED : PATH_HEAL_NORMAL);
endfunction

// the healing is given up: 1 for HOLD writes not confirmed, 2 for
// confirmation reads never answered
function automatic void model_abandoned(int reason);
  model.abandoned = 1'b1;
  model.abandon_reason = reason;
endfunction

// the healing switch at t0
function automatic void model_healed(bit reversed);
  model_clear_split();
  model.mode = reversed ? MODE_REVERSED : MODE_NORMAL;
  model.open = model.link;
  model.closed = 1'b0;
  model.position_valid = 1'b0;
  model.position_from_p = 1'b0;
  model.heals++;
endfunction
