// =============================================================================
// snd_host_rd_eq.sv
// Equivalence miter of the read table and a mutant copy
// =============================================================================

module snd_host_rd_eq
  import snd_pkg::*;
  import snd_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   cut,
    input logic                   resp_ones,
    input mrrs_e                  mrrs,
    input logic [CRS_RETRY_W-1:0] crs_retry,
    input logic                   tick,

    input logic                 alloc_valid,
    input logic [HOST_ID_W-1:0] alloc_id,
    input logic [         63:0] alloc_addr,
    input logic [AXI_LEN_W-1:0] alloc_len,
    input logic [          2:0] alloc_size,
    input logic                 alloc_cfg,
    input logic                 alloc_type1,
    input logic [HOST_ID_W-1:0] query_id,

    input logic spl_grant,
    input logic rty_grant,

    input logic                          rel_valid,
    input rel_status_e                   rel_status,
    input logic        [RING_LINE_W-1:0] rel_line,
    input logic        [RING_SPAN_W-1:0] rel_lines,

    input logic beat_take,
    input logic beat_done
);

  // ===========================================================================
  // Original and mutant
  // ===========================================================================
  typedef struct packed {
    logic                   alloc_ready;
    logic [OWED_W-1:0]      owed;
    logic                   id_hit;
    logic                   spl_valid;
    np_req_t                spl_req;
    logic                   rty_valid;
    np_req_t                rty_req;
    logic                   ring_rd_en;
    logic [RING_LINE_W-1:0] ring_rd_line;
    logic                   beat_valid;
    rbeat_t                 beat;
    logic                   empty;
  } side_t;

  side_t gold;
  side_t gate;

  snd_host_rd u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .cut         (cut),
      .resp_ones   (resp_ones),
      .mrrs        (mrrs),
      .crs_retry   (crs_retry),
      .tick        (tick),
      .alloc_valid (alloc_valid),
      .alloc_id    (alloc_id),
      .alloc_addr  (alloc_addr),
      .alloc_len   (alloc_len),
      .alloc_size  (alloc_size),
      .alloc_cfg   (alloc_cfg),
      .alloc_type1 (alloc_type1),
      .alloc_ready (gold.alloc_ready),
      .owed        (gold.owed),
      .query_id    (query_id),
      .id_hit      (gold.id_hit),
      .spl_valid   (gold.spl_valid),
      .spl_req     (gold.spl_req),
      .spl_grant   (spl_grant),
      .rty_valid   (gold.rty_valid),
      .rty_req     (gold.rty_req),
      .rty_grant   (rty_grant),
      .rel_valid   (rel_valid),
      .rel_status  (rel_status),
      .rel_line    (rel_line),
      .rel_lines   (rel_lines),
      .ring_rd_en  (gold.ring_rd_en),
      .ring_rd_line(gold.ring_rd_line),
      .beat_valid  (gold.beat_valid),
      .beat        (gold.beat),
      .beat_take   (beat_take),
      .beat_done   (beat_done),
      .empty       (gold.empty)
  );

  snd_host_rd_mutant u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .cut         (cut),
      .resp_ones   (resp_ones),
      .mrrs        (mrrs),
      .crs_retry   (crs_retry),
      .tick        (tick),
      .alloc_valid (alloc_valid),
      .alloc_id    (alloc_id),
      .alloc_addr  (alloc_addr),
      .alloc_len   (alloc_len),
      .alloc_size  (alloc_size),
      .alloc_cfg   (alloc_cfg),
      .alloc_type1 (alloc_type1),
      .alloc_ready (gate.alloc_ready),
      .owed        (gate.owed),
      .query_id    (query_id),
      .id_hit      (gate.id_hit),
      .spl_valid   (gate.spl_valid),
      .spl_req     (gate.spl_req),
      .spl_grant   (spl_grant),
      .rty_valid   (gate.rty_valid),
      .rty_req     (gate.rty_req),
      .rty_grant   (rty_grant),
      .rel_valid   (rel_valid),
      .rel_status  (rel_status),
      .rel_line    (rel_line),
      .rel_lines   (rel_lines),
      .ring_rd_en  (gate.ring_rd_en),
      .ring_rd_line(gate.ring_rd_line),
      .beat_valid  (gate.beat_valid),
      .beat        (gate.beat),
      .beat_take   (beat_take),
      .beat_done   (beat_done),
      .empty       (gate.empty)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset first. The AR decode passes INCR bursts of at most 8 bytes a beat
  // that stay inside 4 KB, and configuration reads of one beat of at most 4
  // bytes. Grants and R takes answer a valid offer.
  logic                   started = 1'b0;
  logic [BURST_OFF_W-1:0] alloc_step;
  logic [BURST_OFF_W-1:0] alloc_end;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign alloc_step = BURST_OFF_W'(1'b1) << alloc_size;
  assign alloc_end  = ({1'b0, alloc_addr[11:0]} & ~(alloc_step - 1'b1)) +
                      ((BURST_OFF_W'(alloc_len) + 1'b1) << alloc_size);

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (alloc_valid) begin
      assume (alloc_size <= 3'd3);
      assume (alloc_end <= BURST_OFF_W'(13'h1000));
      if (alloc_cfg) begin
        assume ((alloc_len == '0) && (alloc_size <= 3'd2));
      end
    end
    if (spl_grant) begin
      assume (gold.spl_valid);
    end
    if (rty_grant) begin
      assume (gold.rty_valid);
    end
    if (beat_take) begin
      assume (gold.beat_valid);
    end
  end

  // ===========================================================================
  // Equal outputs
  // ===========================================================================
  // Request and beat fields count only with their valid
  always_comb begin
    if (started && rst_n) begin
      assert (gold.alloc_ready == gate.alloc_ready);
      assert (gold.owed == gate.owed);
      assert (gold.id_hit == gate.id_hit);
      assert (gold.spl_valid == gate.spl_valid);
      assert (gold.rty_valid == gate.rty_valid);
      assert (gold.ring_rd_en == gate.ring_rd_en);
      assert (gold.beat_valid == gate.beat_valid);
      assert (gold.empty == gate.empty);
      if (gold.spl_valid) begin
        assert (gold.spl_req == gate.spl_req);
      end
      if (gold.rty_valid) begin
        assert (gold.rty_req == gate.rty_req);
      end
      if (gold.ring_rd_en) begin
        assert (gold.ring_rd_line == gate.ring_rd_line);
      end
      if (gold.beat_valid) begin
        assert (gold.beat == gate.beat);
      end
    end
  end

endmodule
