// =============================================================================
// snd_dma_rdq_eq.sv
// Equivalence miter of the device read queue and a mutant copy
// =============================================================================

module snd_dma_rdq_eq
  import snd_pkg::*;
  import snd_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Port configuration and state
    input mps_e             mps,
    input rcb_e             rcb,
    input logic [     15:0] req_id,
    input logic             db_enable,
    input logic [     27:0] db_base,
    input logic [     27:0] db_limit,
    input logic             gate,
    input logic [SEQ_W-1:0] retired,

    // Requests
    input logic                 np_valid,
    input logic [TLP_HDR_W-1:0] np_hdr,
    input logic [    SEQ_W-1:0] np_stamp,
    input logic                 np_unsup,

    // AXI read side
    input logic              ar_grant,
    input logic              r_valid,
    input logic [SLOT_W-1:0] r_slot,
    input logic              r_last,
    input logic              r_error,

    // Beat engine
    input logic       cpl_grant,
    input logic       slot_release,
    input logic [1:0] slot_release_count
);

  // Idle code of the planner state
  localparam logic [1:0] PLAN_IDLE = 2'd0;

  // ===========================================================================
  // Original and mutant
  // ===========================================================================
  logic                       ar_req_gold;
  logic                       ar_req_gate;
  logic     [ MEM_ADDR_W-1:0] ar_addr_gold;
  logic     [ MEM_ADDR_W-1:0] ar_addr_gate;
  logic     [   AR_LEN_W-1:0] ar_len_gold;
  logic     [   AR_LEN_W-1:0] ar_len_gate;
  logic     [     SLOT_W-1:0] ar_slot_gold;
  logic     [     SLOT_W-1:0] ar_slot_gate;
  logic     [SLOT_LINE_W-1:0] r_line_gold;
  logic     [SLOT_LINE_W-1:0] r_line_gate;
  logic                       cpl_valid_gold;
  logic                       cpl_valid_gate;
  cpl_cmd_t                   cpl_cmd_gold;
  cpl_cmd_t                   cpl_cmd_gate;
  logic                       ur_error_gold;
  logic                       ur_error_gate;
  logic                       ca_error_gold;
  logic                       ca_error_gate;
  logic     [  TLP_HDR_W-1:0] ca_hdr_gold;
  logic     [  TLP_HDR_W-1:0] ca_hdr_gate;
  logic                       idle_gold;
  logic                       idle_gate;

  snd_dma_rdq u_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .mps               (mps),
      .rcb               (rcb),
      .req_id            (req_id),
      .db_enable         (db_enable),
      .db_base           (db_base),
      .db_limit          (db_limit),
      .gate              (gate),
      .retired           (retired),
      .np_valid          (np_valid),
      .np_hdr            (np_hdr),
      .np_stamp          (np_stamp),
      .np_unsup          (np_unsup),
      .ar_req            (ar_req_gold),
      .ar_addr           (ar_addr_gold),
      .ar_len            (ar_len_gold),
      .ar_slot           (ar_slot_gold),
      .ar_grant          (ar_grant),
      .r_valid           (r_valid),
      .r_slot            (r_slot),
      .r_last            (r_last),
      .r_error           (r_error),
      .r_line            (r_line_gold),
      .cpl_valid         (cpl_valid_gold),
      .cpl_cmd           (cpl_cmd_gold),
      .cpl_grant         (cpl_grant),
      .slot_release      (slot_release),
      .slot_release_count(slot_release_count),
      .ur_error          (ur_error_gold),
      .ca_error          (ca_error_gold),
      .ca_hdr            (ca_hdr_gold),
      .idle              (idle_gold)
  );

  snd_dma_rdq_mutant u_gate (
      .clk               (clk),
      .rst_n             (rst_n),
      .mps               (mps),
      .rcb               (rcb),
      .req_id            (req_id),
      .db_enable         (db_enable),
      .db_base           (db_base),
      .db_limit          (db_limit),
      .gate              (gate),
      .retired           (retired),
      .np_valid          (np_valid),
      .np_hdr            (np_hdr),
      .np_stamp          (np_stamp),
      .np_unsup          (np_unsup),
      .ar_req            (ar_req_gate),
      .ar_addr           (ar_addr_gate),
      .ar_len            (ar_len_gate),
      .ar_slot           (ar_slot_gate),
      .ar_grant          (ar_grant),
      .r_valid           (r_valid),
      .r_slot            (r_slot),
      .r_last            (r_last),
      .r_error           (r_error),
      .r_line            (r_line_gate),
      .cpl_valid         (cpl_valid_gate),
      .cpl_cmd           (cpl_cmd_gate),
      .cpl_grant         (cpl_grant),
      .slot_release      (slot_release),
      .slot_release_count(slot_release_count),
      .ur_error          (ur_error_gate),
      .ca_error          (ca_error_gate),
      .ca_hdr            (ca_hdr_gate),
      .idle              (idle_gate)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset first. Every other input is free, because both sides see the same
  // values and no output property is claimed beyond their agreement.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Equal outputs
  // ===========================================================================
  // The completion command counts only with its valid, as at the beat engine.
  always_comb begin
    if (started) begin
      assert (ar_req_gold == ar_req_gate);
      assert (ar_addr_gold == ar_addr_gate);
      assert (ar_len_gold == ar_len_gate);
      assert (ar_slot_gold == ar_slot_gate);
      assert (r_line_gold == r_line_gate);
      assert (cpl_valid_gold == cpl_valid_gate);
      assert (ur_error_gold == ur_error_gate);
      assert (ca_error_gold == ca_error_gate);
      assert (ca_hdr_gold == ca_hdr_gate);
      assert (idle_gold == idle_gate);
      if (cpl_valid_gold) begin
        assert (cpl_cmd_gold == cpl_cmd_gate);
      end
    end
  end

`ifdef SND_EQ_INDUCT
  // ===========================================================================
  // Induction strengthening
  // ===========================================================================
  // Both sides hold the same state, except the planner address while the
  // planner is idle, since every load out of idle writes it. Every register
  // is listed, so a missing one fails the induction rather than weakening it.
  always_comb begin
    if (started) begin
      for (int i = 0; i < DRD_RING; i++) begin
        assert (u_gold.ring[i] == u_gate.ring[i]);
      end
      assert (u_gold.met == u_gate.met);
      assert (u_gold.alloc_ptr == u_gate.alloc_ptr);

      assert (u_gold.walk_ptr == u_gate.walk_ptr);
      assert (u_gold.walk_busy == u_gate.walk_busy);
      assert (u_gold.walk_addr == u_gate.walk_addr);
      assert (u_gold.walk_end == u_gate.walk_end);

      assert (u_gold.plan_state == u_gate.plan_state);
      assert (u_gold.plan_ptr == u_gate.plan_ptr);
      assert (u_gold.plan_dw0 == u_gate.plan_dw0);
      assert (u_gold.plan_dw1 == u_gate.plan_dw1);
      assert (u_gold.plan_base == u_gate.plan_base);
      assert (u_gold.plan_wide == u_gate.plan_wide);
      assert (u_gold.plan_locked == u_gate.plan_locked);
      assert (u_gold.plan_zero == u_gate.plan_zero);
      assert (u_gold.plan_end == u_gate.plan_end);
      assert (u_gold.plan_bc == u_gate.plan_bc);
      assert (u_gold.plan_lower == u_gate.plan_lower);
      assert (u_gold.plan_slot == u_gate.plan_slot);
      assert (u_gold.plan_status == u_gate.plan_status);
      assert (u_gold.plan_abort == u_gate.plan_abort);
      if (u_gold.plan_state != PLAN_IDLE) begin
        assert (u_gold.plan_addr == u_gate.plan_addr);
      end

      assert (u_gold.slot_alloc == u_gate.slot_alloc);
      assert (u_gold.slot_free == u_gate.slot_free);
      assert (u_gold.slot_done == u_gate.slot_done);
      assert (u_gold.slot_error == u_gate.slot_error);
      assert (u_gold.slot_line == u_gate.slot_line);
      assert (u_gold.engine_reading == u_gate.engine_reading);
    end
  end
`endif

endmodule
