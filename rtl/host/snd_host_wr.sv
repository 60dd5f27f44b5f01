// =============================================================================
// snd_host_wr.sv
// Host W channel intake, MemWr staging and sending
// =============================================================================

module snd_host_wr
  import snd_pkg::*;
  import snd_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input mps_e [NUM_PORTS-1:0]               mps,
    input logic [NUM_PORTS-1:0]               usable,
    input logic [NUM_PORTS-1:0][WQ_DEPTH-1:0] contained,
    input logic [NUM_PORTS-1:0][        15:0] req_id,

    // Commands from AW decode, in AW order
    input  logic  cmd_valid,
    input  wcmd_t cmd,
    output logic  cmd_ready,

    // Host write data
    input  logic                   s_axi_wvalid,
    output logic                   s_axi_wready,
    input  logic [HOST_DATA_W-1:0] s_axi_wdata,
    input  logic [HOST_STRB_W-1:0] s_axi_wstrb,
    input  logic                   s_axi_wlast,

    // P request streams
    output logic [ NUM_PORTS-1:0] p_valid,
    input  logic [ NUM_PORTS-1:0] p_ready,
    output logic                  p_sop,
    output logic                  p_eop,
    output logic [ TLP_HDR_W-1:0] p_hdr,
    output logic [TLP_DATA_W-1:0] p_data,
    output logic [TLP_KEEP_W-1:0] p_keep,

    // Write progress
    output logic                 local_wdone,
    output logic                 wdone_valid,
    output logic                 wdone_port,
    output logic [ WQ_IDX_W-1:0] wdone_idx,
    output logic                 pdone_a_valid,
    output logic                 pdone_a_port,
    output logic [ WQ_IDX_W-1:0] pdone_a_idx,
    output logic                 pdone_b_valid,
    output logic                 pdone_b_port,
    output logic [ WQ_IDX_W-1:0] pdone_b_idx,
    output logic                 cfgwr_valid,
    output logic                 cfgwr_port,
    output logic [ WQ_IDX_W-1:0] cfgwr_idx,
    output logic [         31:0] cfgwr_data,
    output logic [          3:0] cfgwr_be,
    input  logic [NUM_PORTS-1:0] cfgwr_ready,

    // W held because a port's P queue is full, and the end of each burst
    output logic [NUM_PORTS-1:0] w_held,
    output logic                 w_burst_end
);

  // ===========================================================================
  // Command queue
  // ===========================================================================
  logic  head_valid;
  wcmd_t head;
  logic  head_pop;

  snd_host_fifo #(
      .WIDTH($bits(wcmd_t)),
      .DEPTH(WCMD_DEPTH)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_valid),
      .in_ready (cmd_ready),
      .in_data  (cmd),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head)
  );

  // ===========================================================================
  // Beat intake, narrow beats merge into their quadword
  // ===========================================================================
  logic        first_q;
  logic [11:0] beat_addr_q;
  logic [11:0] beat_addr;
  logic [11:0] beat_next;
  logic [ 7:0] strobes;
  logic        beat_last;
  logic        qw_end;
  logic        w_hs;

  logic        qw_valid_q;
  logic        qw_full_q;
  wqw_t        qw_q;
  logic        qw_take;
  logic        qw_room;

  assign beat_addr = first_q ? head.addr[11:0] : beat_addr_q;
  assign strobes   = s_axi_wstrb & beat_lanes(beat_addr[2:0], head.size);
  assign beat_last = s_axi_wlast;

  always_comb begin
    logic [11:0] step;
    step      = 12'd1 << head.size;
    beat_next = (beat_addr & ~(step - 1'b1)) + step;
  end

  assign qw_end       = (beat_next[2:0] == 3'd0) || beat_last;
  assign qw_room      = !qw_valid_q || !qw_full_q || qw_take;
  assign s_axi_wready = rst_n && head_valid && (head.local_ans || qw_room);
  assign w_hs         = s_axi_wvalid && s_axi_wready;
  assign head_pop     = w_hs && beat_last;
  assign local_wdone  = w_hs && beat_last && head.local_ans;
  assign w_burst_end  = head_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q     <= 1'b1;
      beat_addr_q <= '0;
      qw_valid_q  <= 1'b0;
      qw_full_q   <= 1'b0;
    end else begin
      if (w_hs) begin
        first_q     <= beat_last;
        beat_addr_q <= beat_next;
      end
      if (w_hs && !head.local_ans) begin
        qw_valid_q <= 1'b1;
        qw_full_q  <= qw_end;
      end else if (qw_take) begin
        qw_valid_q <= 1'b0;
        qw_full_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_hs && !head.local_ans) begin
      qw_q.is_cfg  <= head.is_cfg;
      qw_q.port    <= head.port;
      qw_q.idx     <= head.idx;
      qw_q.last    <= beat_last;
      qw_q.qw_addr <= {head.addr[63:12], beat_addr[11:3]};
      if (!qw_valid_q || qw_full_q) begin
        qw_q.be   <= strobes;
        qw_q.data <= s_axi_wdata;
      end else begin
        qw_q.be <= qw_q.be | strobes;
        for (int b = 0; b < HOST_STRB_W; b++) begin
          if (strobes[b]) begin
            qw_q.data[8*b+:8] <= s_axi_wdata[8*b+:8];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Forming, staging and sending
  // ===========================================================================
  logic                    stage_wr_en;
  logic   [  WSTAGE_W-1:0] stage_wr_line;
  logic   [TLP_DATA_W-1:0] stage_wr_data;
  logic   [    WSTAGE_W:0] stage_wptr;
  logic   [    WSTAGE_W:0] stage_rptr;
  logic   [    WSTAGE_W:0] stage_room;
  logic                    stage_rd_en;
  logic   [  WSTAGE_W-1:0] stage_rd_line;

  logic                    fdesc_valid;
  wdesc_t                  fdesc;
  logic                    fdesc_ready;
  logic                    sdesc_valid;
  wdesc_t                  sdesc;
  logic                    sdesc_pop;
  logic   [ NUM_PORTS-1:0] blocked;

  assign stage_room = (WSTAGE_W + 1)'($unsigned(WSTAGE_LINES)) - (stage_wptr - stage_rptr);

  snd_host_wform u_wform (
      .clk          (clk),
      .rst_n        (rst_n),
      .mps          (mps),
      .qw_valid     (qw_valid_q && qw_full_q),
      .qw           (qw_q),
      .qw_take      (qw_take),
      .stage_wr_en  (stage_wr_en),
      .stage_wr_line(stage_wr_line),
      .stage_wr_data(stage_wr_data),
      .stage_wptr   (stage_wptr),
      .stage_room   (stage_room),
      .desc_valid   (fdesc_valid),
      .desc         (fdesc),
      .desc_ready   (fdesc_ready),
      .wdone_valid  (wdone_valid),
      .wdone_port   (wdone_port),
      .wdone_idx    (wdone_idx)
  );

  snd_ram_2p #(
      .DEPTH(WSTAGE_LINES),
      .WIDTH(TLP_DATA_W)
  ) u_stage (
      .clk    (clk),
      .wr_en  (stage_wr_en),
      .wr_addr(stage_wr_line),
      .wr_mask({TLP_KEEP_W{1'b1}}),
      .wr_data(stage_wr_data),
      .rd_en  (stage_rd_en),
      .rd_addr(stage_rd_line),
      .rd_data(p_data)
  );

  snd_host_fifo #(
      .WIDTH($bits(wdesc_t)),
      .DEPTH(WDESC_DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fdesc_valid),
      .in_ready (fdesc_ready),
      .in_data  (fdesc),
      .out_valid(sdesc_valid),
      .out_ready(sdesc_pop),
      .out_data (sdesc)
  );

  snd_host_wsend u_wsend (
      .clk          (clk),
      .rst_n        (rst_n),
      .usable       (usable),
      .contained    (contained),
      .req_id       (req_id),
      .desc_valid   (sdesc_valid),
      .desc         (sdesc),
      .desc_pop     (sdesc_pop),
      .stage_rd_en  (stage_rd_en),
      .stage_rd_line(stage_rd_line),
      .stage_rptr   (stage_rptr),
      .p_valid      (p_valid),
      .p_ready      (p_ready),
      .p_sop        (p_sop),
      .p_eop        (p_eop),
      .p_hdr        (p_hdr),
      .p_keep       (p_keep),
      .pdone_a_valid(pdone_a_valid),
      .pdone_a_port (pdone_a_port),
      .pdone_a_idx  (pdone_a_idx),
      .pdone_b_valid(pdone_b_valid),
      .pdone_b_port (pdone_b_port),
      .pdone_b_idx  (pdone_b_idx),
      .cfgwr_valid  (cfgwr_valid),
      .cfgwr_port   (cfgwr_port),
      .cfgwr_idx    (cfgwr_idx),
      .cfgwr_data   (cfgwr_data),
      .cfgwr_be     (cfgwr_be),
      .cfgwr_ready  (cfgwr_ready),
      .blocked      (blocked)
  );

  // W is held for P space when data waits and the sender is stuck on a port
  assign w_held = (s_axi_wvalid && head_valid && !head.local_ans && !s_axi_wready) ? blocked : '0;

endmodule
