module bdc_dma_complete #(
    parameter type tag_t = bdc_pkg::bdc_dma_tag_t,
    parameter type error_t = bdc_pkg::bdc_error_t,
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned ENTRY_W = 3,
    parameter int unsigned OUTSTANDING = 8,
    parameter int unsigned LINE_ADDR_W = 10
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // oldest descriptor without a completion
    input  logic                              pending,
    input  logic   [             ENTRY_W-1:0] head_entry,
    // entry state
    input  logic   [bdc_pkg::DMA_INDEX_W-1:0] index           [ENTRIES],
    input  logic   [                    63:0] address         [ENTRIES],
    input  logic   [                    63:0] buffer          [ENTRIES],
    input  logic   [                    10:0] length          [ENTRIES],
    input  logic   [             ENTRIES-1:0] ring,
    input  logic   [                     2:0] result          [ENTRIES],
    input  logic   [                     3:0] detail          [ENTRIES],
    input  logic   [ bdc_pkg::DMA_SLOT_W-1:0] slot            [ENTRIES],
    input  tag_t                              tag             [ENTRIES],
    input  logic   [     bdc_pkg::COPIES-1:0] copies          [ENTRIES],
    input  logic   [             ENTRIES-1:0] merged,
    input  logic   [             ENTRIES-1:0] position,
    input  logic   [             ENTRIES-1:0] broken,
    input  logic   [     bdc_pkg::NODE_W-1:0] hop             [ENTRIES],
    input  logic   [      bdc_pkg::WKC_W-1:0] wkc_sum         [ENTRIES],
    input  logic   [      bdc_pkg::WKC_W-1:0] wkc_first       [ENTRIES],
    input  logic   [       bdc_pkg::NS_W-1:0] egress          [ENTRIES],
    input  logic   [       bdc_pkg::NS_W-1:0] ingress         [ENTRIES],
    // the head entry's completion is written, its write-back is over
    output logic                              finish,
    output logic                              failed,
    output logic                              write_back_done,
    output logic                              write_back_error,
    // error log
    output logic                              error_valid,
    output error_t                            error_record,
    // lines of the slot memory
    output logic                              line_valid,
    input  logic                              line_ready,
    output logic   [         LINE_ADDR_W-1:0] line_address,
    input  logic                              line_data_valid,
    input  logic   [                   127:0] line_data,
    // AXI4 write channels
    output logic   [                    63:0] m_axi_awaddr,
    output logic   [                     7:0] m_axi_awlen,
    output logic                              m_axi_awvalid,
    input  logic                              m_axi_awready,
    output logic   [                   127:0] m_axi_wdata,
    output logic   [                    15:0] m_axi_wstrb,
    output logic                              m_axi_wlast,
    output logic                              m_axi_wvalid,
    input  logic                              m_axi_wready,
    input  logic   [                     1:0] m_axi_bresp,
    input  logic                              m_axi_bvalid,
    output logic                              m_axi_bready
);

  import bdc_pkg::*;

  localparam logic [2:0] ResultNone = 3'd0;
  localparam logic [2:0] ResultReturned = 3'd1;
  localparam logic [2:0] ResultLost = 3'd2;
  localparam logic [2:0] ResultWkcShort = 3'd3;
  localparam logic [2:0] ResultRejected = 3'd4;
  localparam logic [2:0] ResultError = 3'd5;

  localparam logic [3:0] DetailTooLong = 4'd1;
  localparam logic [3:0] DetailMalformed = 4'd2;

  // completions and write-backs, in index order

  typedef enum logic [2:0] {
    COMPLETE_IDLE,
    COMPLETE_WRITE_BACK,
    COMPLETE_BUILD,
    COMPLETE_WRITE,
    COMPLETE_FINISH
  } complete_e;

  complete_e         complete_q;
  logic              job_valid;
  logic              job_ready;
  logic              job_completion;
  logic      [ 63:0] job_address;
  logic      [255:0] job_data;
  logic      [255:0] completion_data;
  logic              job_done_valid;
  logic              job_done_error;
  logic              job_sent_q;
  logic              completion_error_q;

  assign job_completion = complete_q == COMPLETE_WRITE;
  assign job_valid = (complete_q == COMPLETE_WRITE_BACK || complete_q == COMPLETE_WRITE) &&
      !job_sent_q;
  assign job_address = job_completion ? {address[head_entry][63:6], 6'b100000} : buffer[head_entry];
  assign job_data = completion_data;
  assign write_back_error = complete_q == COMPLETE_WRITE_BACK && job_done_valid && job_done_error;
  assign write_back_done = complete_q == COMPLETE_WRITE_BACK && job_done_valid;
  assign failed = result[head_entry] inside {ResultLost, ResultRejected, ResultError} ||
      completion_error_q;
  assign finish = complete_q == COMPLETE_FINISH;

  // completion words; fields that do not apply stay zero
  always_comb begin
    logic with_frame;
    logic with_return;
    with_return = result[head_entry] inside {ResultReturned, ResultWkcShort};
    with_frame = with_return || result[head_entry] == ResultLost;
    completion_data = '0;
    completion_data[0] = 1'b1;
    completion_data[3:1] = result[head_entry];
    completion_data[7:4] = detail[head_entry];
    if (with_frame) begin
      completion_data[9:8] = copies[head_entry];
      completion_data[10] = merged[head_entry] && with_return;
      completion_data[12] = position[head_entry] && with_return;
      completion_data[11] = broken[head_entry];
      completion_data[127:64] = egress[head_entry];
      completion_data[201:192] = tag[head_entry].tag;
      completion_data[205:202] = tag[head_entry].gen;
    end
    if (with_return) begin
      completion_data[24:16]   = hop[head_entry];
      completion_data[47:32]   = wkc_sum[head_entry];
      completion_data[63:48]   = wkc_first[head_entry];
      completion_data[191:128] = ingress[head_entry];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q <= COMPLETE_IDLE;
      job_sent_q <= 1'b0;
      completion_error_q <= 1'b0;
    end else begin
      if (job_valid && job_ready) begin
        job_sent_q <= 1'b1;
      end
      case (complete_q)
        COMPLETE_IDLE: begin
          completion_error_q <= 1'b0;
          if (pending && result[head_entry] != ResultNone) begin
            complete_q <= (result[head_entry] inside {ResultReturned, ResultWkcShort}) ?
                COMPLETE_WRITE_BACK : COMPLETE_BUILD;
          end
        end
        COMPLETE_WRITE_BACK: begin
          if (job_done_valid) begin
            job_sent_q <= 1'b0;
            complete_q <= COMPLETE_BUILD;
          end
        end
        COMPLETE_BUILD: begin
          complete_q <= COMPLETE_WRITE;
        end
        COMPLETE_WRITE: begin
          if (job_done_valid) begin
            job_sent_q <= 1'b0;
            completion_error_q <= job_done_error;
            complete_q <= COMPLETE_FINISH;
          end
        end
        default: begin
          complete_q <= COMPLETE_IDLE;
        end
      endcase
    end
  end

  bdc_dma_write #(
      .OUTSTANDING(OUTSTANDING),
      .LINE_ADDR_W(LINE_ADDR_W)
  ) u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (job_valid),
      .start_ready     (job_ready),
      .start_completion(job_completion),
      .start_address   (job_address),
      .start_bytes     (length[head_entry]),
      .start_slot      (slot[head_entry]),
      .start_data      (job_data),
      .done_valid      (job_done_valid),
      .done_error      (job_done_error),
      .line_valid      (line_valid),
      .line_ready      (line_ready),
      .line_address    (line_address),
      .line_data_valid (line_data_valid),
      .line_data       (line_data),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready)
  );

  // error records

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid  <= 1'b0;
      error_record <= '0;
    end else begin
      error_valid <= 1'b0;
      error_record <= '0;
      error_record.ring <= ring[head_entry];
      error_record.port <= {ring[head_entry], 1'b0};
      error_record.tag <= TAG_W'(index[head_entry]);
      if (complete_q == COMPLETE_BUILD) begin
        error_valid <= 1'b1;
        case (result[head_entry])
          ResultWkcShort: begin
            error_record.code <= ERR_WKC_SHORT;
            error_record.tag  <= tag[head_entry].tag;
          end
          ResultRejected: begin
            error_record.code <= detail[head_entry] == DetailTooLong ? ERR_DMA_TOO_LONG :
                ERR_DMA_GATE_TIMEOUT;
          end
          ResultError: begin
            error_record.code <= detail[head_entry] == DetailMalformed ? ERR_DMA_DESCRIPTOR :
                ERR_DMA_AXI;
          end
          // the ring logs ERR_LOST for the retired tag
          default: error_valid <= 1'b0;
        endcase
      end
      if (complete_q == COMPLETE_WRITE && job_done_valid && job_done_error) begin
        error_valid <= 1'b1;
        error_record.code <= ERR_DMA_AXI;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> job_valid)
  else $error("bdc_dma_complete: write job withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) job_done_valid |-> job_sent_q)
  else $error("bdc_dma_complete: write done without a job");

  assert property (@(posedge clk) disable iff (!rst_n) finish |-> pending)
  else $error("bdc_dma_complete: completion without a descriptor");

  assert property (@(posedge clk) disable iff (!rst_n) complete_q != COMPLETE_IDLE |->
                   result[head_entry] != ResultNone)
  else $error("bdc_dma_complete: completion of a descriptor without a result");
`endif

endmodule
