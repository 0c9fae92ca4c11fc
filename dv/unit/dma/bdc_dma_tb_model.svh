// Reference of one descriptor, from "Interface", DMA descriptors. The ring
// side of the testbench fills in what happened to the frame, and the
// expected completion, buffer and error record follow from that alone.

typedef byte unsigned byte_array_t[$];

class bdc_dma_tb_desc;
  int unsigned     index;
  longint unsigned entry_address;
  longint unsigned buffer;
  int unsigned     length;
  bit              ring;
  bit              mailbox;
  bit              irq;
  int unsigned     expected_wkc;
  bit              malformed;
  bit              desc_error;
  bit              read_error;
  bit              write_error;
  bit              completion_error;
  bit              too_long;
  byte_array_t     area;
  byte_array_t     returned_area;

  // what the ring did
  bit              taken;
  bit              lost;
  bit              returned;
  int unsigned     tag;
  int unsigned     gen;
  bit              broken;
  logic [1:0]      copies;
  logic [1:0]      retire_copies;
  logic [1:0]      expected_copies = 2'b01;
  bit              merged;
  bit              position_both;
  int unsigned     hop;
  longint unsigned egress;
  longint unsigned ingress;
  bit              retired;
  int unsigned     slot;
  int unsigned     run;
  bit              index_valid = 1'b1;
  bit              egress_from_p;
  bit              arrival_port;
  logic [31:0]     arrival_count;
endclass

// the datagram walk of a node: datagrams wholly inside the area, up to the
// first with more-follows clear
function automatic void walk_area(input byte_array_t area, output int starts[$],
                                  output int wkcs[$]);
  int d;
  int o;
  int i;
  starts.delete();
  wkcs.delete();
  d = 0;
  while (d + 12 <= area.size()) begin
    o = {area[d+7][2:0], area[d+6]};
    i = {area[d+9][2:0], area[d+8]};
    if (d + 12 + o + i > area.size()) break;
    starts.push_back(d);
    wkcs.push_back(d + 10 + o + i);
    if (!area[d+1][7]) break;
    d = d + 12 + o + i;
  end
endfunction

function automatic int unsigned wkc_sum_of(input byte_array_t area);
  int starts[$];
  int wkcs[$];
  int unsigned sum;
  walk_area(area, starts, wkcs);
  sum = 0;
  foreach (wkcs[k]) sum = (sum + {area[wkcs[k]+1], area[wkcs[k]]}) & 16'hFFFF;
  return sum;
endfunction

function automatic int unsigned wkc_first_of(input byte_array_t area);
  int starts[$];
  int wkcs[$];
  walk_area(area, starts, wkcs);
  if (wkcs.size() == 0) return 0;
  return {area[wkcs[0]+1], area[wkcs[0]]};
endfunction

// a chain of datagrams filling the area, now and then followed by bytes that
// hold no whole datagram, or ended early by more-follows
function automatic byte_array_t make_area(input int unsigned length);
  byte_array_t area;
  int left;
  int d;
  area = {};
  for (int k = 0; k < int'(length); k++) area.push_back(byte'(random.below(256)));
  d = 0;
  left = length;
  while (left >= 12) begin
    int o;
    int i;
    int room;
    room = left - 12;
    if (room > 0 && chance(70)) begin
      o = random.below(room + 1);
      i = random.below(room - o + 1);
    end else begin
      o = room;
      i = 0;
    end
    if (chance(50)) begin
      o = 0;
      i = 0;
    end
    if (random.below(4) == 0) begin
      o = room / 2;
      i = room - o;
    end
    area[d+1] = (left - (12 + o + i) >= 12 && !chance(5)) ? 8'h80 : 8'h00;
    // position commands now and then where copies are merged
    if (random_inputs && chance(30)) area[d] = byte'(1 + random.below(3));
    area[d+6] = byte'(o[7:0]);
    area[d+7] = byte'({5'b0, o[10:8]});
    area[d+8] = byte'(i[7:0]);
    area[d+9] = byte'({5'b0, i[10:8]});
    if (!random_inputs) for (int k = 0; k < i; k++) area[d+10+o+k] = 0;
    area[d+10+o+i] = 0;
    area[d+11+o+i] = 0;
    if (!area[d+1][7]) break;
    d += 12 + o + i;
    left -= 12 + o + i;
  end
  return area;
endfunction

// what the nodes make of it: inputs and WKCs of every datagram they process
function automatic byte_array_t nodes_process(input byte_array_t area);
  int starts[$];
  int wkcs[$];
  byte_array_t out;
  out = area;
  walk_area(area, starts, wkcs);
  foreach (starts[k]) begin
    int d;
    int o;
    int i;
    d = starts[k];
    o = {area[d+7][2:0], area[d+6]};
    i = {area[d+9][2:0], area[d+8]};
    for (int b = 0; b < i; b++) out[d+10+o+b] = byte'(random.below(256));
    out[wkcs[k]] = byte'(random.below(NodeHops + 1));
    out[wkcs[k]+1] = chance(10) ? byte'(random.below(256)) : 8'h00;
  end
  return out;
endfunction

// two partial copies of a frame launched in broken mode: each datagram is
// processed by the P half, the S half, both or neither, and a datagram with a
// position command by one half at most unless both_position is set
function automatic void nodes_process_halves(input byte_array_t area, input bit both_position,
                                             output byte_array_t half_p,
                                             output byte_array_t half_s);
  int starts[$];
  int wkcs[$];
  half_p = area;
  half_s = area;
  walk_area(area, starts, wkcs);
  foreach (starts[k]) begin
    int d;
    int o;
    int i;
    int who;
    d = starts[k];
    o = {area[d+7][2:0], area[d+6]};
    i = {area[d+9][2:0], area[d+8]};
    who = random.below(4);
    if (area[d] inside {8'h01, 8'h02, 8'h03}) begin
      if (both_position && chance(60)) who = 3;
      else if (who == 3 && !both_position) who = 1 + random.below(2);
    end
    if (who[0]) begin
      for (int b = 0; b < i; b++) half_p[d+10+o+b] = byte'(random.below(256));
      half_p[wkcs[k]] = byte'(1 + random.below(NodeHops));
      half_p[wkcs[k]+1] = chance(10) ? byte'(random.below(256)) : 8'h00;
    end
    if (who[1]) begin
      for (int b = 0; b < i; b++) half_s[d+10+o+b] = byte'(random.below(256));
      half_s[wkcs[k]] = byte'(1 + random.below(NodeHops));
      half_s[wkcs[k]+1] = chance(10) ? byte'(random.below(256)) : 8'h00;
    end
  end
endfunction

// "Interface", Merging copies: the first copy is taken whole, a datagram of
// the second with a nonzero WKC replaces one whose WKC is zero and is ORed
// into one processed by both, and the two WKCs are summed
function automatic byte_array_t merge_copies(input byte_array_t first, input byte_array_t second);
  int starts[$];
  int wkcs[$];
  byte_array_t out;
  out = first;
  walk_area(first, starts, wkcs);
  foreach (starts[k]) begin
    int d;
    int o;
    int i;
    logic [15:0] wkc_first;
    logic [15:0] wkc_second;
    d = starts[k];
    o = {first[d+7][2:0], first[d+6]};
    i = {first[d+9][2:0], first[d+8]};
    wkc_first = {first[wkcs[k]+1], first[wkcs[k]]};
    wkc_second = {second[wkcs[k]+1], second[wkcs[k]]};
    if (wkc_second == 0) continue;
    for (int b = 0; b < i; b++) begin
      if (wkc_first == 0) out[d+10+o+b] = second[d+10+o+b];
      else out[d+10+o+b] = first[d+10+o+b] | second[d+10+o+b];
    end
    {out[wkcs[k]+1], out[wkcs[k]]} = wkc_first + wkc_second;
  end
  return out;
endfunction

// "Interface", Merging copies: a datagram with a position command that both
// copies processed makes the merged frame a length error
function automatic bit position_both_of(input byte_array_t first, input byte_array_t second);
  int starts[$];
  int wkcs[$];
  walk_area(first, starts, wkcs);
  foreach (starts[k]) begin
    if (first[starts[k]] inside {8'h01, 8'h02, 8'h03} &&
        {first[wkcs[k]+1], first[wkcs[k]]} != 0 && {second[wkcs[k]+1], second[wkcs[k]]} != 0)
      return 1'b1;
  end
  return 1'b0;
endfunction

function automatic int unsigned wire_ns_of(input int unsigned length);
  int unsigned bytes;
  bytes = 22 + length;
  if (bytes < 60) bytes = 60;
  return 8 * (8 + bytes + 4 + 12);
endfunction

function automatic int expected_result(input bdc_dma_tb_desc d, output int detail);
  detail = 0;
  if (d.desc_error) begin
    detail = 1;
    return ResultError;
  end
  if (d.malformed) begin
    detail = 2;
    return ResultError;
  end
  if (d.too_long) begin
    detail = 1;
    return ResultRejected;
  end
  if (d.read_error) begin
    detail = 3;
    return ResultError;
  end
  if (!d.taken) begin
    detail = 2;
    return ResultRejected;
  end
  if (d.lost) return ResultLost;
  if (d.write_error) begin
    detail = 4;
    return ResultError;
  end
  if (d.expected_wkc != 0 && wkc_sum_of(d.returned_area) < d.expected_wkc) return ResultWkcShort;
  return ResultReturned;
endfunction

// the 32 completion bytes as the block must write them
function automatic byte_array_t expected_completion(input bdc_dma_tb_desc d);
  byte_array_t c;
  int result;
  int detail;
  logic [255:0] bits;
  bit with_frame;
  bit with_return;
  result = expected_result(d, detail);
  with_return = result == ResultReturned || result == ResultWkcShort;
  with_frame = with_return || result == ResultLost;
  bits = '0;
  bits[0] = 1'b1;
  bits[3:1] = 3'(result);
  bits[7:4] = 4'(detail);
  if (with_frame) begin
    bits[9:8] = d.copies;
    bits[10] = d.merged && with_return;
    bits[12] = d.position_both && with_return;
    bits[11] = d.broken;
    bits[127:64] = d.egress;
    bits[201:192] = 10'(d.tag);
    bits[205:202] = 4'(d.gen);
  end
  if (with_return) begin
    bits[24:16] = 9'(d.hop);
    bits[47:32] = 16'(wkc_sum_of(d.returned_area));
    bits[63:48] = 16'(wkc_first_of(d.returned_area));
    bits[191:128] = d.ingress;
  end
  c = {};
  for (int k = 0; k < 32; k++) c.push_back(bits[8*k+:8]);
  return c;
endfunction

function automatic bit expected_failed(input bdc_dma_tb_desc d);
  int detail;
  int result;
  result = expected_result(d, detail);
  return result == ResultLost || result == ResultRejected || result == ResultError ||
      d.completion_error;
endfunction

// error records of the descriptor, codes in order of logging
function automatic void expected_records(input bdc_dma_tb_desc d, output int codes[$]);
  int detail;
  int result;
  codes.delete();
  result = expected_result(d, detail);
  case (result)
    ResultWkcShort: codes.push_back(ERR_WKC_SHORT);
    ResultRejected: codes.push_back(detail == 1 ? ERR_DMA_TOO_LONG : ERR_DMA_GATE_TIMEOUT);
    ResultError: codes.push_back(detail == 2 ? ERR_DMA_DESCRIPTOR : ERR_DMA_AXI);
    default: ;
  endcase
  if (d.completion_error) codes.push_back(ERR_DMA_AXI);
endfunction
