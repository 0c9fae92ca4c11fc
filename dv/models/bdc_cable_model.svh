// one full-duplex cable; a loss cuts both directions
class bdc_cable_model;

  real                    delay_ns;
  real                    jitter_ns;
  // frames still to be lost whole, from drop_from on
  int unsigned            drop_frames;
  real                    drop_from;
  local bdc_model_random  random;
  local bit               up;
  local real              change_time [$];
  local bit               change_up   [$];

  // frames still arriving at either end
  local bdc_model_frame   passing      [$];
  local real              passing_sfd  [$];
  local real              passing_end  [$];
  local int               passing_visit[$];

  function new(real delay, real jitter, int unsigned seed, int unsigned index);
    delay_ns = delay;
    jitter_ns = jitter;
    random = new(seed, 1000 + index);
    up = 1'b1;
  endfunction

  // delay of one frame, jitter spread evenly over jitter_ns
  function real draw_delay();
    return delay_ns + jitter_ns * (random.uniform() - 0.5);
  endfunction

  function bit is_up();
    return up;
  endfunction

  function bit up_at(real at);
    for (int i = change_time.size() - 1; i >= 0; i--) if (change_time[i] <= at) return change_up[i];
    return change_time.size() == 0 ? up : !change_up[0];
  endfunction

  // first instant in [from, upto] at which the link is down, or -1
  function real first_down(real from, real upto);
    if (!up_at(from)) return from;
    foreach (change_time[i]) if (!change_up[i] && change_time[i] > from && change_time[i] <= upto) return change_time[i];
    return -1.0;
  endfunction

  // bytes that reach the far end when the link drops at lost_at
  static function int bytes_before(real lost_at, real sfd_at);
    if (lost_at < sfd_at) return 0;
    return int'($floor((lost_at - sfd_at) / GMII_PERIOD));
  endfunction

  static function void cut_frame(bdc_model_frame frame, int keep, int visit);
    if (keep >= frame.wire_bytes()) return;
    if (frame.cut_len < 0 || keep < frame.cut_len) frame.cut_len = keep;
    if (frame.cut_visit < 0 || visit < frame.cut_visit) frame.cut_visit = visit;
  endfunction

  // a frame whose sfd reaches the far end at sfd_at; visit numbers the node
  // the frame reaches next along its path
  function void carry(bdc_model_frame frame, real sfd_at, int visit, real now);
    real start;
    real finish;
    real lost_at;
    start = sfd_at - PREAMBLE_TIME;
    finish = sfd_at + GMII_PERIOD * frame.wire_bytes();
    if (drop_frames > 0 && start >= drop_from) begin
      drop_frames--;
      cut_frame(frame, 0, visit);
      return;
    end
    lost_at = first_down(start, finish < now ? finish : now);
    if (lost_at >= 0.0) begin
      cut_frame(frame, bytes_before(lost_at, sfd_at), visit);
      return;
    end
    if (finish <= now) return;

    for (int i = passing.size() - 1; i >= 0; i--) begin
      if (passing_end[i] < now) begin
        passing.delete(i);
        passing_sfd.delete(i);
        passing_end.delete(i);
        passing_visit.delete(i);
      end
    end
    passing.push_back(frame);
    passing_sfd.push_back(sfd_at);
    passing_end.push_back(finish);
    passing_visit.push_back(visit);
  endfunction

  function void lose(real now);
    if (!up) return;
    up = 1'b0;
    change_time.push_back(now);
    change_up.push_back(1'b0);
    foreach (passing[i]) if (passing_end[i] > now) cut_frame(passing[i], bytes_before(now, passing_sfd[i]), passing_visit[i]);
    passing.delete();
    passing_sfd.delete();
    passing_end.delete();
    passing_visit.delete();
  endfunction

  function void restore(real now);
    if (up) return;
    up = 1'b1;
    change_time.push_back(now);
    change_up.push_back(1'b1);
  endfunction

endclass
