module bdc_dc_engine_table #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type job_t = bdc_pkg::bdc_dc_job_t,
    localparam int unsigned EntryW = 256,
    localparam int unsigned IndexW = $clog2(Cfg.nodes)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // node results of the returned frames
    input  logic                                  node_valid,
    output logic                                  node_ready,
    // only the kind of the job is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t                                  node_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [bdc_pkg::NODE_W-1:0] node_index,
    input  logic             [           127:0]  node_data,
    input  logic             [            31:0]  baseline_ns,
    input  logic             [            63:0]  egress_ns,
    // computing and writing
    input  logic                                  access_read,
    input  logic             [      IndexW-1:0]  access_index,
    output logic             [      EntryW-1:0]  access_data,
    input  logic                                  access_write,
    input  logic             [      IndexW-1:0]  access_write_index,
    input  logic             [      EntryW-1:0]  access_write_data,
    // DC node window
    input  logic                                  window_valid,
    input  logic             [      IndexW-1:0]  window_index,
    output logic                                  window_rsp_valid,
    output logic             [      EntryW-1:0]  window_data
);

  import bdc_pkg::*;

  typedef enum logic [2:0] {
    UPDATE_IDLE,
    UPDATE_READ,
    UPDATE_WAIT,
    UPDATE_A,
    UPDATE_B,
    UPDATE_C,
    UPDATE_D,
    UPDATE_WRITE
  } update_e;

  update_e                 state_q;
  bdc_dc_job_kind_e        kind_q;
  logic     [IndexW-1:0]   index_q;
  logic     [     127:0]   data_q;
  logic     [EntryW-1:0]   entry_q;
  logic     [      32:0]   low_q;
  logic     [      31:0]   high_q;
  logic     [      31:0]   path_ns_q;

  logic                    ram_read;
  logic     [IndexW-1:0]   ram_read_index;
  logic     [EntryW-1:0]   ram_data;
  logic                    ram_write;
  logic     [IndexW-1:0]   ram_write_index;
  logic     [EntryW-1:0]   ram_write_data;

  assign node_ready = state_q == UPDATE_IDLE;

  // read port: updates, then the engine, then the register window
  logic window_take;
  logic window_take_q;

  assign window_take = window_valid && state_q != UPDATE_READ && !access_read;
  always_comb begin
    ram_read = 1'b1;
    ram_read_index = window_index;
    if (state_q == UPDATE_READ) begin
      ram_read_index = index_q;
    end else if (access_read) begin
      ram_read_index = access_index;
    end else if (!window_valid) begin
      ram_read = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_take_q <= 1'b0;
    end else begin
      window_take_q <= window_take;
    end
  end

  assign window_rsp_valid = window_take_q;
  assign window_data = ram_data;
  assign access_data = ram_data;

  // read-modify-write of one entry per node result
  logic [31:0] first_time;
  logic [31:0] second_time;

  assign first_time  = data_q[31:0];
  assign second_time = data_q[63:32];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= UPDATE_IDLE;
      kind_q <= DC_JOB_LATCH;
      index_q <= '0;
      data_q <= '0;
      entry_q <= '0;
      low_q <= '0;
      high_q <= '0;
      path_ns_q <= '0;
    end else begin
      case (state_q)
        UPDATE_IDLE: begin
          if (node_valid) begin
            kind_q <= node_job.kind;
            index_q <= IndexW'(node_index - 1'b1);
            data_q <= node_data;
            state_q <= UPDATE_READ;
          end
        end
        UPDATE_READ: state_q <= UPDATE_WAIT;
        UPDATE_WAIT: begin
          entry_q <= ram_data;
          state_q <= UPDATE_A;
        end
        UPDATE_A: begin
          state_q <= UPDATE_B;
          case (kind_q)
            DC_JOB_READ_FIRST: begin
              entry_q[31:0] <= second_time - first_time;
              entry_q[63:32] <= first_time;
              entry_q[127:64] <= data_q[127:64];
              state_q <= UPDATE_WRITE;
            end
            DC_JOB_READ_LATCH: low_q <= {1'b0, second_time - first_time};
            DC_JOB_READ_RATE: low_q <= {1'b0, first_time - entry_q[63:32]};
            default: begin
              // path delay to whole ns, ties to even
              low_q <= {1'b0, entry_q[191:160]} + 33'h7F + 33'(entry_q[168]);
              high_q <= data_q[127:96] + egress_ns[63:32];
            end
          endcase
        end
        UPDATE_B: begin
          state_q <= UPDATE_C;
          case (kind_q)
            DC_JOB_READ_LATCH: begin
              entry_q[31:0] <= entry_q[31:0] + low_q[31:0];
              state_q <= UPDATE_WRITE;
            end
            DC_JOB_READ_RATE: begin
              entry_q[63:32] <= 32'(bdc_pkg::split_difference(low_q[31:0], baseline_ns));
              state_q <= UPDATE_WRITE;
            end
            default: begin
              path_ns_q <= {8'b0, low_q[31:8]};
              low_q <= {1'b0, data_q[95:64]} + {1'b0, egress_ns[31:0]};
            end
          endcase
        end
        UPDATE_C: begin
          // offset + egress + path, then less the node's system time
          high_q <= high_q + 32'(low_q[32]);
          low_q <= {1'b0, low_q[31:0]} + {1'b0, path_ns_q};
          state_q <= UPDATE_D;
        end
        UPDATE_D: begin
          high_q <= high_q + 32'(low_q[32]) - second_time;
          low_q <= {1'b0, low_q[31:0]} - {1'b0, first_time};
          state_q <= UPDATE_WRITE;
        end
        UPDATE_WRITE: begin
          state_q <= UPDATE_IDLE;
        end
        default: state_q <= UPDATE_IDLE;
      endcase
    end
  end

  // the borrow of the low word is taken at the write
  logic [EntryW-1:0] update_data;

  always_comb begin
    update_data = entry_q;
    if (kind_q == DC_JOB_READ_TIME) begin
      update_data[223:192] = low_q[31:0];
      update_data[255:224] = high_q - 32'(low_q[32]);
    end
  end

  always_comb begin
    ram_write = access_write;
    ram_write_index = access_write_index;
    ram_write_data = access_write_data;
    if (state_q == UPDATE_WRITE) begin
      ram_write = 1'b1;
      ram_write_index = index_q;
      ram_write_data = update_data;
    end
  end

  bdc_ram_1r1w #(
      .DEPTH(Cfg.nodes),
      .WIDTH(EntryW)
  ) u_nodes (
      .clk  (clk),
      .rst_n(rst_n),
      .read (ram_read),
      .raddr(ram_read_index),
      .rdata(ram_data),
      .write(ram_write),
      .waddr(ram_write_index),
      .wdata(ram_write_data)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {node_valid, access_read, access_write, window_valid}
  ))
  else $error("bdc_dc_engine_table: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n) !(access_write && state_q == UPDATE_WRITE))
  else $error("bdc_dc_engine_table: engine write meets an update");

  assert property (@(posedge clk) disable iff (!rst_n) node_valid && node_ready |->
                   node_index != '0 && 32'(node_index) <= Cfg.nodes)
  else $error("bdc_dc_engine_table: node outside the table");

  assert property (@(posedge clk) disable iff (!rst_n) access_read |-> state_q != UPDATE_READ)
  else $error("bdc_dc_engine_table: engine read meets an update");
`endif

endmodule
