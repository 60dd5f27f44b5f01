// =============================================================================
// snd_host_wform.sv
// Greedy MemWr forming and DW packing into staging
// =============================================================================

module snd_host_wform
  import snd_pkg::*;
  import snd_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input mps_e [NUM_PORTS-1:0] mps,

    // Quadwords of the write bursts in address order
    input  logic qw_valid,
    input  wqw_t qw,
    output logic qw_take,

    // Staging write port and space
    output logic                  stage_wr_en,
    output logic [  WSTAGE_W-1:0] stage_wr_line,
    output logic [TLP_DATA_W-1:0] stage_wr_data,
    output logic [    WSTAGE_W:0] stage_wptr,
    input  logic [    WSTAGE_W:0] stage_room,

    // Descriptors
    output logic   desc_valid,
    output wdesc_t desc,
    input  logic   desc_ready,

    // Burst fully taken from W
    output logic                wdone_valid,
    output logic                wdone_port,
    output logic [WQ_IDX_W-1:0] wdone_idx
);

  // ===========================================================================
  // Forming state and one step per DW
  // ===========================================================================
  typedef struct packed {
    logic                  open;
    logic                  gap;
    logic                  s_even;
    logic [3:0]            be_first;
    logic [3:0]            be_last;
    logic [TLP_DW_W-1:0]   len;
    logic [61:0]           dw_addr;
    logic [WSTAGE_W-1:0]   first_line;
    logic [WSTAGE_W:0]     wptr;
    logic [TLP_DATA_W-1:0] acc;
  } form_t;

  typedef struct packed {
    form_t                 st;
    logic                  wr;
    logic [WSTAGE_W-1:0]   wr_line;
    logic [TLP_DATA_W-1:0] wr_data;
    logic                  push;
    wdesc_t                desc;
  } step_t;

  function automatic wdesc_t close_desc(input logic [WSTAGE_W-1:0] first_line, input logic [TLP_DW_W-1:0] len,
                                        input logic [3:0] be_first, input logic [3:0] be_last,
                                        input logic [61:0] dw_addr, input logic last, input logic port,
                                        input logic [WQ_IDX_W-1:0] idx);
    wdesc_t d;
    d         = '0;
    d.kind    = WD_MEM;
    d.port    = port;
    d.idx     = idx;
    d.last    = last;
    d.line    = first_line;
    d.nlines  = 5'((len + TLP_DW_W'(2'd3)) >> 2);
    d.len     = len;
    d.fbe     = be_first;
    d.lbe     = (len == TLP_DW_W'(1'b1)) ? 4'd0 : be_last;
    d.dw_addr = dw_addr;
    return d;
  endfunction

  // One DW in address order, extend the open TLP or close it and start anew
  function automatic step_t step_dw(input form_t st, input logic [3:0] be, input logic [31:0] data,
                                    input logic [61:0] dw_addr, input logic wide_block, input logic port,
                                    input logic [WQ_IDX_W-1:0] idx);
    step_t              r;
    logic               boundary;
    logic               high_first;
    logic               low_last;
    logic               single;
    logic               extend;
    logic  [       1:0] lane;
    logic  [WSTAGE_W:0] wptr;
    r    = '0;
    r.st = st;
    if (be == 4'd0) begin
      if (st.open) begin
        r.st.gap = 1'b1;
      end
      return r;
    end

    boundary = wide_block ? (dw_addr[5:0] == 6'd0) : (dw_addr[4:0] == 5'd0);
    high_first = (st.be_first == 4'b1111) || (st.be_first == 4'b1110) ||
                 (st.be_first == 4'b1100) || (st.be_first == 4'b1000);
    low_last = (be == 4'b1111) || (be == 4'b0111) || (be == 4'b0011) || (be == 4'b0001);
    single = (st.len == TLP_DW_W'(1'b1));
    extend     = st.open && !st.gap && !boundary &&
                 (single || (st.be_last == 4'b1111)) &&
                 ((single && st.s_even) || (high_first && low_last));

    if (extend) begin
      lane                       = st.len[1:0];
      r.st.acc[{lane, 5'd0}+:32] = data;
      r.st.len                   = st.len + 1'b1;
      r.st.be_last               = be;
      if (lane == 2'd3) begin
        r.wr      = 1'b1;
        r.wr_line = st.wptr[WSTAGE_W-1:0];
        r.wr_data = r.st.acc;
        r.st.wptr = st.wptr + 1'b1;
      end
    end else begin
      wptr = st.wptr;
      if (st.open) begin
        r.push = 1'b1;
        r.desc = close_desc(st.first_line, st.len, st.be_first, st.be_last, st.dw_addr, 1'b0, port, idx);
        if (st.len[1:0] != 2'd0) begin
          r.wr      = 1'b1;
          r.wr_line = st.wptr[WSTAGE_W-1:0];
          r.wr_data = st.acc;
          wptr      = st.wptr + 1'b1;
        end
      end
      r.st.open       = 1'b1;
      r.st.gap        = 1'b0;
      r.st.s_even     = !dw_addr[0];
      r.st.be_first   = be;
      r.st.be_last    = be;
      r.st.len        = TLP_DW_W'(1'b1);
      r.st.dw_addr    = dw_addr;
      r.st.first_line = wptr[WSTAGE_W-1:0];
      r.st.wptr       = wptr;
      r.st.acc        = '0;
      r.st.acc[31:0]  = data;
    end
    return r;
  endfunction

  // End of the burst closes the open TLP, or marks a burst with no TLP
  function automatic step_t step_end(input form_t st, input logic port, input logic [WQ_IDX_W-1:0] idx);
    step_t r;
    r         = '0;
    r.st      = st;
    r.push    = 1'b1;
    r.st.open = 1'b0;
    r.st.gap  = 1'b0;
    if (st.open) begin
      r.desc = close_desc(st.first_line, st.len, st.be_first, st.be_last, st.dw_addr, 1'b1, port, idx);
      if (st.len[1:0] != 2'd0) begin
        r.wr      = 1'b1;
        r.wr_line = st.wptr[WSTAGE_W-1:0];
        r.wr_data = st.acc;
        r.st.wptr = st.wptr + 1'b1;
      end
    end else begin
      r.desc      = '0;
      r.desc.kind = WD_DONE;
      r.desc.port = port;
      r.desc.idx  = idx;
      r.desc.last = 1'b1;
    end
    return r;
  endfunction

  // ===========================================================================
  // Events of one quadword, at most one line write and one push per cycle
  // ===========================================================================
  form_t  st_q;
  logic   lo_done_q;
  logic   hi_done_q;
  step_t  ev_lo;
  step_t  ev_hi;
  step_t  ev_end;
  wdesc_t cfg_desc;
  logic   mps_256;
  logic   room_ok;
  logic   lo_pend;
  logic   hi_pend;
  logic   end_pend;
  logic   lo_go;
  logic   hi_go;
  logic   end_go;
  logic   cfg_go;
  logic   item_done;

  assign mps_256  = (mps[qw.port] == MPS_256);
  assign room_ok  = (stage_room != '0);
  assign lo_pend  = qw_valid && !qw.is_cfg && !lo_done_q;
  assign hi_pend  = qw_valid && !qw.is_cfg && !hi_done_q;
  assign end_pend = qw_valid && !qw.is_cfg && qw.last;

  always_comb begin
    form_t after_lo;
    form_t after_hi;
    logic  wr_used;
    logic  push_used;
    ev_lo = step_dw(st_q, qw.be[3:0], qw.data[31:0], {qw.qw_addr, 1'b0}, mps_256, qw.port, qw.idx);
    after_lo = lo_pend ? ev_lo.st : st_q;
    ev_hi = step_dw(after_lo, qw.be[7:4], qw.data[63:32], {qw.qw_addr, 1'b1}, mps_256, qw.port, qw.idx);
    after_hi = hi_pend ? ev_hi.st : after_lo;
    ev_end = step_end(after_hi, qw.port, qw.idx);

    lo_go = lo_pend && (!ev_lo.wr || room_ok) && (!ev_lo.push || desc_ready);
    wr_used = lo_go && ev_lo.wr;
    push_used = lo_go && ev_lo.push;
    hi_go     = hi_pend && (!lo_pend || lo_go) &&
                (!ev_hi.wr || (room_ok && !wr_used)) &&
                (!ev_hi.push || (desc_ready && !push_used));
    wr_used = wr_used || (hi_go && ev_hi.wr);
    push_used = push_used || (hi_go && ev_hi.push);
    end_go    = end_pend && (!hi_pend || hi_go) &&
                (!ev_end.wr || (room_ok && !wr_used)) &&
                (!ev_end.push || (desc_ready && !push_used));
  end

  // Configuration write, the one DW that carries strobes, because the decode
  // admits only accesses inside one DW and the lanes are already masked
  always_comb begin
    logic       upper;
    logic [3:0] be;
    upper            = (qw.be[3:0] == 4'd0);
    be               = upper ? qw.be[7:4] : qw.be[3:0];
    cfg_desc         = '0;
    cfg_desc.kind    = (be != 4'd0) ? WD_CFG : WD_DONE;
    cfg_desc.port    = qw.port;
    cfg_desc.idx     = qw.idx;
    cfg_desc.last    = 1'b1;
    cfg_desc.fbe     = be;
    cfg_desc.dw_addr = {30'd0, upper ? qw.data[63:32] : qw.data[31:0]};
  end

  assign cfg_go    = qw_valid && qw.is_cfg && desc_ready;
  assign item_done = cfg_go || ((!hi_pend || hi_go) && (!end_pend || end_go) && qw_valid && !qw.is_cfg);
  assign qw_take   = item_done;

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    stage_wr_en   = 1'b0;
    stage_wr_line = '0;
    stage_wr_data = '0;
    desc_valid    = 1'b0;
    desc          = '0;
    if (lo_go && ev_lo.wr) begin
      stage_wr_en   = 1'b1;
      stage_wr_line = ev_lo.wr_line;
      stage_wr_data = ev_lo.wr_data;
    end else if (hi_go && ev_hi.wr) begin
      stage_wr_en   = 1'b1;
      stage_wr_line = ev_hi.wr_line;
      stage_wr_data = ev_hi.wr_data;
    end else if (end_go && ev_end.wr) begin
      stage_wr_en   = 1'b1;
      stage_wr_line = ev_end.wr_line;
      stage_wr_data = ev_end.wr_data;
    end
    if (cfg_go) begin
      desc_valid = 1'b1;
      desc       = cfg_desc;
    end else if (lo_go && ev_lo.push) begin
      desc_valid = 1'b1;
      desc       = ev_lo.desc;
    end else if (hi_go && ev_hi.push) begin
      desc_valid = 1'b1;
      desc       = ev_hi.desc;
    end else if (end_go && ev_end.push) begin
      desc_valid = 1'b1;
      desc       = ev_end.desc;
    end
  end

  assign stage_wptr  = st_q.wptr;
  assign wdone_valid = cfg_go || end_go;
  assign wdone_port  = qw.port;
  assign wdone_idx   = qw.idx;

  // ===========================================================================
  // State
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      st_q      <= '0;
      lo_done_q <= 1'b0;
      hi_done_q <= 1'b0;
    end else begin
      if (end_go) begin
        st_q <= ev_end.st;
      end else if (hi_go) begin
        st_q <= ev_hi.st;
      end else if (lo_go) begin
        st_q <= ev_lo.st;
      end
      if (item_done) begin
        lo_done_q <= 1'b0;
        hi_done_q <= 1'b0;
      end else begin
        lo_done_q <= lo_done_q || lo_go;
        hi_done_q <= hi_done_q || hi_go;
      end
    end
  end

endmodule
