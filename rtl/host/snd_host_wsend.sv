// =============================================================================
// snd_host_wsend.sv
// Staged MemWr TLPs onto the P request streams
// =============================================================================

module snd_host_wsend
  import snd_pkg::*;
  import snd_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0]               usable,
    input logic [NUM_PORTS-1:0][WQ_DEPTH-1:0] contained,
    input logic [NUM_PORTS-1:0][        15:0] req_id,

    // Descriptors
    input  logic   desc_valid,
    input  wdesc_t desc,
    output logic   desc_pop,

    // Staging read port, data one cycle after the request and held after
    output logic                stage_rd_en,
    output logic [WSTAGE_W-1:0] stage_rd_line,
    output logic [  WSTAGE_W:0] stage_rptr,

    // P request streams, data comes from the staging read register
    output logic [ NUM_PORTS-1:0] p_valid,
    input  logic [ NUM_PORTS-1:0] p_ready,
    output logic                  p_sop,
    output logic                  p_eop,
    output logic [ TLP_HDR_W-1:0] p_hdr,
    output logic [TLP_KEEP_W-1:0] p_keep,

    // Write progress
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

    // Output held by a full P queue
    output logic [NUM_PORTS-1:0] blocked
);

  // ===========================================================================
  // Output beat and TLP in progress
  // ===========================================================================
  logic                  o_valid_q;
  logic                  o_port_q;
  logic                  o_sop_q;
  logic                  o_eop_q;
  logic [ TLP_HDR_W-1:0] o_hdr_q;
  logic [TLP_KEEP_W-1:0] o_keep_q;
  logic                  o_last_q;
  logic [  WQ_IDX_W-1:0] o_idx_q;
  logic                  o_ready;
  logic                  o_free;

  logic                  s_active_q;
  logic [  WSTAGE_W-1:0] s_line_q;
  logic [           4:0] s_nlines_q;
  logic [           1:0] s_tail_q;
  logic [           4:0] s_beat_q;
  logic [    WSTAGE_W:0] rptr_q;
  logic                  s_final;

  assign o_ready = p_ready[o_port_q];
  assign o_free  = !o_valid_q || o_ready;
  assign s_final = (s_beat_q == s_nlines_q - 5'd1);

  function automatic logic [TLP_KEEP_W-1:0] last_keep(input logic [1:0] len);
    case (len)
      2'd1:    return 4'b0001;
      2'd2:    return 4'b0011;
      2'd3:    return 4'b0111;
      default: return 4'b1111;
    endcase
  endfunction

  // ===========================================================================
  // Next action
  // ===========================================================================
  logic       load_first;
  logic       load_next;
  logic       drop;
  logic       send_ok;
  logic [4:0] skip_lines;
  logic       hs_eop;

  // A write that containment has met is never sent, even on a link that has
  // come back. The entry's mark is read by index, because the write-order
  // queue keeps a contained entry until its last descriptor has passed here.
  assign send_ok = usable[desc.port] && !contained[desc.port][desc.idx];

  assign hs_eop = o_valid_q && o_ready && o_eop_q;
  assign load_next = s_active_q && o_free;
  assign load_first = !s_active_q && o_free && desc_valid && (desc.kind == WD_MEM) && send_ok;
  assign drop = !s_active_q && o_free && desc_valid && (desc.kind == WD_MEM) && !send_ok;
  // A CfgWr to send waits for room in its port's issue queue
  assign desc_pop = !s_active_q && o_free && desc_valid &&
      ((desc.kind != WD_CFG) || !send_ok || cfgwr_ready[desc.port]);

  // A TLP that is not sent is skipped in staging
  assign skip_lines = drop ? desc.nlines : 5'd0;
  assign stage_rd_en = load_first || load_next;
  assign stage_rd_line = load_first ? desc.line : (s_line_q + s_beat_q);
  assign stage_rptr = rptr_q;

  // ===========================================================================
  // Progress reports
  // ===========================================================================
  assign pdone_a_valid = hs_eop && o_last_q;
  assign pdone_a_port = o_port_q;
  assign pdone_a_idx = o_idx_q;

  assign pdone_b_valid = (desc_pop && (desc.kind == WD_DONE)) || (drop && desc.last) ||
                         (desc_pop && (desc.kind == WD_CFG) && !send_ok);
  assign pdone_b_port = desc.port;
  assign pdone_b_idx = desc.idx;

  assign cfgwr_valid = desc_pop && (desc.kind == WD_CFG) && send_ok;
  assign cfgwr_port = desc.port;
  assign cfgwr_idx = desc.idx;
  assign cfgwr_data = desc.dw_addr[31:0];
  assign cfgwr_be = desc.fbe;

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_valid_q  <= 1'b0;
      o_port_q   <= 1'b0;
      o_sop_q    <= 1'b0;
      o_eop_q    <= 1'b0;
      o_last_q   <= 1'b0;
      o_idx_q    <= '0;
      o_keep_q   <= '0;
      s_active_q <= 1'b0;
      s_beat_q   <= '0;
      rptr_q     <= '0;
    end else begin
      if (load_first) begin
        o_valid_q  <= 1'b1;
        o_port_q   <= desc.port;
        o_sop_q    <= 1'b1;
        o_eop_q    <= (desc.nlines == 5'd1);
        o_keep_q   <= (desc.nlines == 5'd1) ? last_keep(desc.len[1:0]) : 4'b1111;
        o_last_q   <= desc.last;
        o_idx_q    <= desc.idx;
        s_active_q <= (desc.nlines != 5'd1);
        s_beat_q   <= 5'd1;
      end else if (load_next) begin
        o_valid_q  <= 1'b1;
        o_sop_q    <= 1'b0;
        o_eop_q    <= s_final;
        o_keep_q   <= s_final ? last_keep(s_tail_q) : 4'b1111;
        s_active_q <= !s_final;
        s_beat_q   <= s_beat_q + 1'b1;
      end else if (o_ready) begin
        o_valid_q <= 1'b0;
      end
      rptr_q <= rptr_q + (WSTAGE_W + 1)'(stage_rd_en) + (WSTAGE_W + 1)'(skip_lines);
    end
  end

  always_ff @(posedge clk) begin
    if (load_first) begin
      s_line_q <= desc.line;
      s_nlines_q <= desc.nlines;
      s_tail_q <= desc.len[1:0];
      o_hdr_q <= mem_hdr(1'b1, desc.dw_addr, {3'd0, desc.len}, req_id[desc.port], 8'd0, desc.fbe, desc.lbe);
    end
  end

  // ===========================================================================
  // Streams
  // ===========================================================================
  always_comb begin
    p_valid           = '0;
    p_valid[o_port_q] = o_valid_q;
    blocked           = '0;
    blocked[o_port_q] = o_valid_q && !o_ready;
  end

  assign p_sop  = o_sop_q;
  assign p_eop  = o_eop_q;
  assign p_hdr  = o_hdr_q;
  assign p_keep = o_keep_q;

endmodule
