// one cyclic copy as the specification predicts it, with its outcome once
// the ring has carried it
class bdc_ref_frame;

  int unsigned           ring;
  int unsigned           slot;
  int unsigned           port;
  int unsigned           bank;
  longint unsigned       cycle;
  longint unsigned       wire_cycle;
  longint                launch_ns;
  byte unsigned          data        [$];
  bdc_desc_t             descs       [$];

  // the tag and generation are the design's choice, so they are masked in
  // the comparison and kept here once seen on the wire
  bit                    seen;
  logic            [9:0] tag;
  logic            [3:0] gen;
  real                   sfd_at;
  real                   deadline_at;

  // outcome
  bit                    retired;
  bdc_ref_status_t       status;
  byte unsigned          returned    [$];

  function int unsigned length();
    return data.size();
  endfunction

  function longint end_ns();
    return launch_ns + wire_ns(data.size());
  endfunction

  // first difference with a frame from the wire, or an empty string
  function string compare(const ref byte unsigned observed[$]);
    if (observed.size() != data.size())
      return $sformatf("length %0d, expected %0d", observed.size(), data.size());
    foreach (data[i]) begin
      byte unsigned mask;
      mask = 8'hFF;
      if (i == TAG_OFFSET) mask = 8'h00;
      if (i == TAG_OFFSET + 1) mask = 8'hC0;
      if ((observed[i] & mask) != (data[i] & mask)) begin
        return
            $sformatf("byte %0d is %02h, expected %02h (mask %02h)", i, observed[i], data[i], mask);
      end
    end
    return "";
  endfunction

  function string describe();
    return $sformatf("ring %0d slot %0d cycle %0d launch %0d ns", ring, slot, cycle, launch_ns);
  endfunction

endclass
