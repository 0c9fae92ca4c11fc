// the block as seen at its register port and on its rings
class bdc_ref_model;

  bdc_ref_ring         rings         [RINGS];
  bdc_ref_dma          dma;
  bdc_ref_reg_t        regs          [    $];
  logic         [31:0] value[logic            [15:0]];
  bit                  servo_enabled;

  function new();
    foreach (rings[r]) rings[r] = new(r);
    dma = new();
    define_registers();
    reset();
  endfunction

  local function void add(logic [15:0] address, string name, bdc_ref_access_e access,
                          logic [31:0] reset_value, logic [31:0] mask, bit known = 1'b1);
    bdc_ref_reg_t entry;
    entry.address = address;
    entry.name = name;
    entry.access = access;
    entry.reset = reset_value;
    entry.mask = mask;
    entry.known = known;
    regs.push_back(entry);
  endfunction

  local function void define_registers();
    // identification and global control
    add(16'h000, "BDC_ID", ACCESS_RO, 32'h4244_4300, '0);
    add(16'h004, "BDC_VERSION", ACCESS_RO, 32'h0001_0000, '0);
    add(16'h008, "BDC_CONFIG0", ACCESS_RO, 32'h2088_4042, '0);
    add(16'h00C, "BDC_CONFIG1", ACCESS_RO, 32'h0400_0200, '0);
    add(16'h010, "BDC_CONTROL", ACCESS_RW, 32'h0000_000F, 32'h0000_000F);
    add(16'h014, "BDC_STATUS", ACCESS_RO, 32'h0000_0000, '0, 1'b0);
    add(16'h018, "BDC_SCRATCH", ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
    for (int p = 0; p < PORTS; p++) begin
      add(16'(16'h040 + 8 * p), $sformatf("PORT_TX_LATENCY[%0d]", p), ACCESS_RW, 32'h0,
          32'h00FF_FFFF);
      add(16'(16'h044 + 8 * p), $sformatf("PORT_RX_LATENCY[%0d]", p), ACCESS_RW, 32'h0,
          32'h00FF_FFFF);
    end

    // time base
    add(16'h100, "TIME_NS_LO", ACCESS_RO, 32'h0, '0, 1'b0);
    add(16'h104, "TIME_NS_HI", ACCESS_RO, 32'h0, '0, 1'b0);
    add(16'h108, "TIME_FRAC", ACCESS_RO, 32'h0, '0, 1'b0);
    add(16'h10C, "TIME_EPOCH", ACCESS_RO, 32'h0, '0, 1'b0);
    add(16'h110, "TIME_LOAD_LO", ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
    add(16'h114, "TIME_LOAD_HI", ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
    add(16'h118, "TIME_STEP_LO", ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
    add(16'h11C, "TIME_STEP_HI", ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
    add(16'h120, "TIME_CMD", ACCESS_WO, 32'h0, 32'h0000_0003);
    add(16'h124, "TIME_RATE", ACCESS_RW, 32'h0, 32'hFFFF_FFFF);

    // servo
    add(16'h200, "SERVO_CTRL", ACCESS_RW, 32'h0000_0004, 32'h0000_0007);
    add(16'h204, "SERVO_KP", ACCESS_RW, 32'h0, 32'h003F_FFFF);
    add(16'h208, "SERVO_KI", ACCESS_RW, 32'h0, 32'h003F_FFFF);
    add(16'h20C, "SERVO_CLAMP", ACCESS_RW, 32'h0044_4444, 32'hFFFF_FFFF);
    add(16'h210, "SERVO_STEP_THRESHOLD", ACCESS_RW, 32'h0000_2710, 32'hFFFF_FFFF);
    add(16'h214, "SERVO_STATUS", ACCESS_RO, 32'h0, '0);
    add(16'h218, "SERVO_OFFSET", ACCESS_RO, 32'h0, '0);
    add(16'h21C, "SERVO_INTEGRATOR", ACCESS_RO, 32'h0, '0);
    add(16'h220, "SERVO_SAMPLES", ACCESS_RO, 32'h0, '0);
    add(16'h224, "SERVO_DISCARDS", ACCESS_RO, 32'h0, '0);
    add(16'h228, "SERVO_STEPS", ACCESS_RO, 32'h0, '0);

    // sync and latch
    for (int k = 0; k < PORTS; k++) begin
      add(16'(16'h300 + 16'h10 * k), $sformatf("SYNC_CTRL[%0d]", k), ACCESS_RW, 32'h0,
          32'h0000_0003);
      add(16'(16'h304 + 16'h10 * k), $sformatf("SYNC_PHASE[%0d]", k), ACCESS_RW, 32'h0,
          32'hFFFF_FFFF);
      add(16'(16'h308 + 16'h10 * k), $sformatf("SYNC_WIDTH[%0d]", k), ACCESS_RW, 32'h0,
          32'hFFFF_FFFF);
      add(16'(16'h380 + 16'h20 * k), $sformatf("LATCH_CTRL[%0d]", k), ACCESS_RW, 32'h0,
          32'h0000_0003);
      add(16'(16'h384 + 16'h20 * k), $sformatf("LATCH_STATUS[%0d]", k), ACCESS_W1C, 32'h0,
          32'h0000_000F);
      add(16'(16'h388 + 16'h20 * k), $sformatf("LATCH_RISE_LO[%0d]", k), ACCESS_RO, 32'h0, '0);
      add(16'(16'h38C + 16'h20 * k), $sformatf("LATCH_RISE_HI[%0d]", k), ACCESS_RO, 32'h0, '0);
      add(16'(16'h390 + 16'h20 * k), $sformatf("LATCH_FALL_LO[%0d]", k), ACCESS_RO, 32'h0, '0);
      add(16'(16'h394 + 16'h20 * k), $sformatf("LATCH_FALL_HI[%0d]", k), ACCESS_RO, 32'h0, '0);
    end

    // interrupts and error log
    add(16'h400, "IRQ_STATUS", ACCESS_W1C, 32'h0, 32'h001F_FFFF, 1'b0);
    add(16'h404, "IRQ_ENABLE", ACCESS_RW, 32'h0, 32'h001F_FFFF);
    add(16'h408, "IRQ_FORCE", ACCESS_WO, 32'h0, 32'h001F_FFFF);
    add(16'h40C, "IRQ_PENDING", ACCESS_RO, 32'h0, '0, 1'b0);
    add(16'h500, "ERR_POP", ACCESS_RO, 32'h0, '0, 1'b0);
    add(16'h504, "ERR_TIME_LO", ACCESS_RO, 32'h0, '0, 1'b0);
    add(16'h508, "ERR_TIME_HI", ACCESS_RO, 32'h0, '0, 1'b0);
    add(16'h50C, "ERR_COUNT", ACCESS_RO, 32'h0, '0, 1'b0);
    add(16'h510, "ERR_DROPPED", ACCESS_RO, 32'h0, '0, 1'b0);
    add(16'h514, "ERR_CTRL", ACCESS_WO, 32'h0, 32'h0000_0003);

    // dma
    add(16'h600, "DMA_CTRL", ACCESS_RW, 32'h0000_0002, 32'h0000_0003);
    add(16'h604, "DMA_CMD", ACCESS_WO, 32'h0, 32'h0000_0001);
    add(16'h608, "DMA_BASE_LO", ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
    add(16'h60C, "DMA_BASE_HI", ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
    add(16'h610, "DMA_SIZE", ACCESS_RW, 32'h0000_0004, 32'h0000_001F);
    add(16'h614, "DMA_TAIL", ACCESS_RW, 32'h0, 32'h0000_FFFF);
    add(16'h618, "DMA_HEAD", ACCESS_RO, 32'h0, '0);
    add(16'h61C, "DMA_FETCH", ACCESS_RO, 32'h0, '0);
    add(16'h620, "DMA_GATE_TIMEOUT", ACCESS_RW, 32'h000F_4240, 32'hFFFF_FFFF);
    add(16'h624, "DMA_STATUS", ACCESS_RO, 32'h0000_0004, '0);
    add(16'h628, "DMA_COMPLETED", ACCESS_RO, 32'h0, '0);
    add(16'h62C, "DMA_FAILED", ACCESS_RO, 32'h0, '0);
    add(16'h630, "DMA_ERROR_INDEX", ACCESS_RO, 32'h0, '0);
  endfunction

  function void reset();
    value.delete();
    foreach (regs[i]) value[regs[i].address] = regs[i].reset;
    foreach (rings[r]) rings[r].reset();
    dma.reset();
    servo_enabled = 1'b0;
  endfunction

  function int find(logic [15:0] address);
    foreach (regs[i]) if (regs[i].address == {address[15:2], 2'b00}) return i;
    return -1;
  endfunction

  // expected response of a write, with its effect on the model
  function logic [1:0] write(logic [15:0] address, logic [31:0] data, logic [3:0] strobe = 4'hF);
    int i;
    address[1:0] = 2'b00;
    if (address >= RING_WINDOW && address < 16'hC000) begin
      if (strobe != 4'hF) return RESP_SLVERR;
      return rings[(address>>14)-1].write(address & 16'h3FFF, data);
    end
    if (address >= 16'h0600 && address < 16'h0700) begin
      if (strobe != 4'hF) return RESP_SLVERR;
      return dma.write(address[7:0], data);
    end
    i = find(address);
    if (i < 0 || strobe != 4'hF || regs[i].access == ACCESS_RO) return RESP_SLVERR;

    // refusals stated with the registers
    case (address)
      16'h120: if (data[1:0] == 2'b11) return RESP_SLVERR;
      16'h124: begin
        if (servo_enabled) return RESP_SLVERR;
        if ($signed(data) > 32'sd4_473_924 || $signed(data) < -32'sd4_473_924) return RESP_SLVERR;
      end
      default: ;
    endcase

    case (regs[i].access)
      ACCESS_RW: value[address] = (value[address] & ~regs[i].mask) | (data & regs[i].mask);
      ACCESS_W1C: value[address] = value[address] & ~(data & regs[i].mask);
      default: ;
    endcase
    if (address == 16'h200) servo_enabled = data[0];
    return RESP_OKAY;
  endfunction

  // expected response and value of a read; known is clear where the value
  // depends on timing or on state that the model does not follow
  function logic [1:0] read(logic [15:0] address, output logic [31:0] data, output bit known);
    int i;
    address[1:0] = 2'b00;
    data = '0;
    known = 1'b0;
    if (address >= RING_WINDOW && address < 16'hC000) begin
      return rings[(address>>14)-1].read(address & 16'h3FFF, data, known);
    end
    if (address >= 16'h0600 && address < 16'h0700) return dma.read(address[7:0], data, known);
    i = find(address);
    if (i < 0) begin
      known = 1'b1;
      return RESP_SLVERR;
    end
    known = regs[i].known;
    data  = regs[i].access == ACCESS_WO ? 32'h0 : value[address];
    return RESP_OKAY;
  endfunction

  function string name_of(logic [15:0] address);
    int i;
    if (address >= RING_WINDOW && address < 16'hC000)
      return $sformatf("ring %0d +%03h", (address >> 14) - 1, address & 16'h3FFF);
    i = find(address);
    return i < 0 ? $sformatf("%04h", address) : regs[i].name;
  endfunction

endclass
