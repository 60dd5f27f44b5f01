// =============================================================================
// snd_host_np.sv
// Tag allocation and NP request register of one port
// =============================================================================

module snd_host_np
  import snd_pkg::*;
  import snd_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        cut,
    input logic [15:0] req_id,

    // Sources, highest priority first
    input  logic    rty_valid,
    input  np_req_t rty_req,
    output logic    rty_grant,
    input  logic    wq_valid,
    input  np_req_t wq_req,
    output logic    wq_grant,
    input  logic    spl_valid,
    input  np_req_t spl_req,
    output logic    spl_grant,

    // Tag allocation
    output logic                   alloc_valid,
    input  logic                   alloc_ready,
    input  logic [      TAG_W-1:0] alloc_tag,
    output logic                   alloc_cfg,
    output logic                   alloc_write,
    output logic                   alloc_vid,
    output logic [   RT_IDX_W-1:0] alloc_entry,
    output logic [RING_LINE_W-1:0] alloc_line,
    output logic [MRD_BYTES_W-1:0] alloc_bytes,
    output logic [            6:0] alloc_lower,

    // NP request stream
    output logic                  np_valid,
    input  logic                  np_ready,
    output logic                  np_sop,
    output logic                  np_eop,
    output logic [ TLP_HDR_W-1:0] np_hdr,
    output logic [TLP_DATA_W-1:0] np_data,
    output logic [TLP_KEEP_W-1:0] np_keep
);

  np_req_t                 sel;
  logic                    load_ok;
  logic                    fire;
  logic                    valid_q;
  logic    [TLP_HDR_W-1:0] hdr_q;
  logic    [         31:0] data_q;
  logic                    write_q;
  logic    [TLP_HDR_W-1:0] hdr_d;
  logic    [          7:0] tag;

  // ===========================================================================
  // Source select
  // ===========================================================================
  always_comb begin
    if (rty_valid) begin
      sel = rty_req;
    end else if (wq_valid) begin
      sel = wq_req;
    end else begin
      sel = spl_req;
    end
  end

  assign load_ok     = !valid_q || np_ready;
  assign alloc_valid = load_ok && !cut && (rty_valid || wq_valid || spl_valid);
  assign fire        = alloc_valid && alloc_ready;
  assign rty_grant   = fire && rty_valid;
  assign wq_grant    = fire && !rty_valid && wq_valid;
  assign spl_grant   = fire && !rty_valid && !wq_valid;

  assign alloc_cfg   = (sel.kind != NP_MRD);
  assign alloc_write = (sel.kind == NP_CFGWR);
  assign alloc_vid   = sel.vid;
  assign alloc_entry = sel.entry;
  assign alloc_line  = sel.line;
  assign alloc_bytes = sel.bytes;
  assign alloc_lower = sel.lower;

  // ===========================================================================
  // Header and output register
  // ===========================================================================
  assign tag         = {3'd0, alloc_tag};

  always_comb begin
    if (sel.kind == NP_MRD) begin
      hdr_d = mem_hdr(1'b0, sel.dw_addr, sel.len, req_id, tag, sel.fbe, sel.lbe);
    end else begin
      hdr_d = cfg_hdr(sel.kind == NP_CFGWR, sel.type1, sel.dw_addr[25:0], req_id, tag, sel.fbe);
    end
  end

  // A request still held when its port is cut is taken and dropped by the
  // scheduler, so valid stays up until ready
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      write_q <= 1'b0;
    end else if (fire) begin
      valid_q <= 1'b1;
      write_q <= (sel.kind == NP_CFGWR);
    end else if (np_ready) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      hdr_q  <= hdr_d;
      data_q <= sel.data;
    end
  end

  assign np_valid = valid_q;
  assign np_sop   = 1'b1;
  assign np_eop   = 1'b1;
  assign np_hdr   = hdr_q;
  assign np_data  = {96'd0, data_q};
  assign np_keep  = {3'd0, write_q};

endmodule
