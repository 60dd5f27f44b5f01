// =============================================================================
// snd_host_rd.sv
// Read table, MRd splitter and R engine of one port
// =============================================================================

module snd_host_rd
  import snd_pkg::*;
  import snd_host_pkg::*;
#(
    parameter int DEPTH = RT_DEPTH,
    parameter int LINES = RING_LINES
) (
    input logic clk,
    input logic rst_n,

    // Port state and modes
    input logic                    cut,
    input logic                    resp_ones,
    input mrrs_e                   mrrs,
    input logic  [CRS_RETRY_W-1:0] crs_retry,
    input logic                    tick,

    // Read table allocation
    input  logic                 alloc_valid,
    input  logic [HOST_ID_W-1:0] alloc_id,
    input  logic [         63:0] alloc_addr,
    input  logic [AXI_LEN_W-1:0] alloc_len,
    input  logic [          2:0] alloc_size,
    input  logic                 alloc_cfg,
    input  logic                 alloc_type1,
    output logic                 alloc_ready,
    output logic [   OWED_W-1:0] owed,

    // ID lookup
    input  logic [HOST_ID_W-1:0] query_id,
    output logic                 id_hit,

    // Requests toward the tag pool and NP queue
    output logic    spl_valid,
    output np_req_t spl_req,
    input  logic    spl_grant,
    output logic    rty_valid,
    output np_req_t rty_req,
    input  logic    rty_grant,

    // Release from the tracker
    input logic                          rel_valid,
    input rel_status_e                   rel_status,
    input logic        [RING_LINE_W-1:0] rel_line,
    input logic        [RING_SPAN_W-1:0] rel_lines,

    // Completion ring read
    output logic                   ring_rd_en,
    output logic [RING_LINE_W-1:0] ring_rd_line,

    // R beats
    output logic   beat_valid,
    output rbeat_t beat,
    input  logic   beat_take,
    input  logic   beat_done,

    output logic empty
);

  localparam int IDX_W = $clog2(DEPTH);
  localparam int PTR_W = IDX_W + 1;
  localparam int LINE_W = $clog2(LINES);
  localparam int RPTR_W = LINE_W + 1;

  // ===========================================================================
  // Read table
  // ===========================================================================
  logic [  HOST_ID_W-1:0] rt_id        [DEPTH];
  logic [           63:0] rt_addr      [DEPTH];
  logic [BURST_OFF_W-1:0] rt_end       [DEPTH];
  logic [  AXI_LEN_W-1:0] rt_len       [DEPTH];
  logic [            2:0] rt_size      [DEPTH];
  logic [            3:0] rt_be        [DEPTH];
  logic [RING_LINE_W-1:0] rt_first_line[DEPTH];
  logic [            7:0] rt_lines     [DEPTH];
  logic [      DEPTH-1:0] rt_cfg;
  logic [      DEPTH-1:0] rt_type1;
  logic [      DEPTH-1:0] rt_cont;
  logic [      DEPTH-1:0] rt_live;

  logic [      PTR_W-1:0] count;
  logic [      PTR_W-1:0] tail_q;
  logic [      PTR_W-1:0] issue_q;
  logic [      PTR_W-1:0] head_q;
  logic                   alloc_fire;
  logic [     OWED_W-1:0] owed_q;

  assign count       = tail_q - head_q;
  assign empty       = (count == '0);
  assign alloc_ready = (count != PTR_W'($unsigned(DEPTH)));
  assign alloc_fire  = alloc_valid && alloc_ready;
  assign owed        = owed_q;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      logic [IDX_W-1:0] offset;
      offset     = IDX_W'($unsigned(i)) - head_q[IDX_W-1:0];
      rt_live[i] = ({1'b0, offset} < count);
    end
  end

  always_comb begin
    id_hit = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (rt_live[i] && (rt_id[i] == query_id)) begin
        id_hit = 1'b1;
      end
    end
  end

  // Burst end offset, the address aligned to the beat size plus the beats
  logic [BURST_OFF_W-1:0] alloc_end;
  logic [            7:0] alloc_lanes;
  logic [            3:0] alloc_be;

  always_comb begin
    logic [BURST_OFF_W-1:0] step;
    logic [BURST_OFF_W-1:0] first;
    step      = BURST_OFF_W'(1'b1) << alloc_size;
    first     = {1'b0, alloc_addr[11:0]} & ~(step - 1'b1);
    alloc_end = first + ((BURST_OFF_W'(alloc_len) + 1'b1) << alloc_size);
  end

  // Configuration byte enables, the beat's bytes inside its DW
  assign alloc_lanes = beat_lanes(alloc_addr[2:0], alloc_size);
  assign alloc_be    = alloc_addr[2] ? alloc_lanes[7:4] : alloc_lanes[3:0];

  always_ff @(posedge clk) begin
    if (alloc_fire) begin
      rt_id[tail_q[IDX_W-1:0]]   <= alloc_id;
      rt_addr[tail_q[IDX_W-1:0]] <= alloc_addr;
      rt_end[tail_q[IDX_W-1:0]]  <= alloc_end;
      rt_len[tail_q[IDX_W-1:0]]  <= alloc_len;
      rt_size[tail_q[IDX_W-1:0]] <= alloc_size;
      rt_be[tail_q[IDX_W-1:0]]   <= alloc_be;
    end
  end

  // ===========================================================================
  // MRd splitter
  // ===========================================================================
  logic [      IDX_W-1:0] ent;
  logic                   spl_has;
  logic                   spl_skip;
  logic                   spl_fresh_q;
  logic [BURST_OFF_W-1:0] spl_cur_q;
  logic [BURST_OFF_W-1:0] spl_mend;
  logic [            5:0] spl_nlines;
  logic                   spl_done;
  logic [RING_LINE_W-1:0] alloc_line;

  // The free pointer only feeds the bound checker's ring use assertions. The AR
  // cap keeps ring use well below LINES, so no request waits for ring room.
  logic [     RPTR_W-1:0] ring_alloc_q;
  logic [     RPTR_W-1:0] ring_free_q;

  // Copy of the entry at issue_q, and the splitter position inside it
  logic [           63:2] issue_addr_q;
  logic [BURST_OFF_W-1:0] issue_end_q;
  logic [            3:0] issue_be_q;
  logic                   issue_cfg_q;
  logic                   issue_type1_q;

  assign ent     = issue_q[IDX_W-1:0];
  assign spl_has = (issue_q != tail_q);

  always_comb begin
    alloc_line             = '0;
    alloc_line[LINE_W-1:0] = ring_alloc_q[LINE_W-1:0];
  end

  always_comb begin
    logic [BURST_OFF_W-1:0] mask;
    logic [BURST_OFF_W-1:0] boundary;
    logic [BURST_OFF_W-1:0] last_byte;
    logic [            9:0] dw_count;
    logic [            3:0] first_be;
    logic [            3:0] last_be;

    case (mrrs)
      MRRS_128: mask = BURST_OFF_W'(8'd127);
      MRRS_256: mask = BURST_OFF_W'(8'd255);
      MRRS_512: mask = BURST_OFF_W'(9'd511);
      default:  mask = BURST_OFF_W'(9'd511);
    endcase
    boundary      = (spl_cur_q | mask) + 1'b1;
    spl_mend      = (issue_end_q < boundary) ? issue_end_q : boundary;
    last_byte     = spl_mend - 1'b1;
    dw_count      = 10'(last_byte[12:2] - spl_cur_q[12:2] + 11'd1);
    first_be      = 4'hF << spl_cur_q[1:0];
    last_be       = 4'hF >> (2'd3 - last_byte[1:0]);
    spl_done      = issue_cfg_q || (spl_mend == issue_end_q);
    spl_nlines    = issue_cfg_q ? 6'd1 : 6'(last_byte[12:4] - spl_cur_q[12:4] + 9'd1);

    spl_req       = '0;
    spl_req.entry = ent;
    spl_req.line  = alloc_line;
    if (issue_cfg_q) begin
      spl_req.kind    = NP_CFGRD;
      spl_req.type1   = issue_type1_q;
      spl_req.dw_addr = issue_addr_q;
      spl_req.len     = 10'd1;
      spl_req.fbe     = issue_be_q;
      spl_req.bytes   = MRD_BYTES_W'(4);
      spl_req.vid     = (issue_addr_q[11:2] == 10'd0) && (issue_be_q[1:0] == 2'b11);
    end else begin
      spl_req.kind    = NP_MRD;
      spl_req.dw_addr = {issue_addr_q[63:12], spl_cur_q[11:2]};
      spl_req.len     = dw_count;
      spl_req.fbe     = (dw_count == 10'd1) ? (first_be & last_be) : first_be;
      spl_req.lbe     = (dw_count == 10'd1) ? 4'd0 : last_be;
      spl_req.bytes   = MRD_BYTES_W'(spl_mend - spl_cur_q);
      spl_req.lower   = spl_cur_q[6:0];
    end
  end

  // Entries answered by containment need no request
  assign spl_skip  = spl_has && (cut || rt_cont[ent]);
  assign spl_valid = spl_has && !cut && !rt_cont[ent];

  // ===========================================================================
  // R engine
  // ===========================================================================
  logic [      IDX_W-1:0] h;
  logic                   r_has;
  logic                   r_fresh_q;
  logic [           11:0] r_addr_q;
  logic [            7:0] r_off_q;
  logic [  AXI_LEN_W-1:0] r_beat_q;
  logic [           11:0] r_addr;
  logic [RING_LINE_W-1:0] r_line;
  logic [     LINE_W-1:0] r_index;
  logic                   r_alloc_ok;
  logic                   r_cont;
  logic                   r_rel_hit;
  logic                   r_seen;
  logic [RING_LINE_W-1:0] r_pair_line;
  logic                   r_pair_seen;
  logic                   r_pair_wait;
  cst_e                   r_st;
  logic [BURST_OFF_W-1:0] r_next;
  logic                   r_line_change;
  logic                   r_free;
  logic                   r_retire;

  logic [      LINES-1:0] line_valid_q;
  cst_e                   line_st           [LINES];

  // Copy of the entry at head_q
  logic [  HOST_ID_W-1:0] head_id_q;
  logic [           63:0] head_addr_q;
  logic [  AXI_LEN_W-1:0] head_len_q;
  logic [            2:0] head_size_q;
  logic [            3:0] head_be_q;
  logic [RING_LINE_W-1:0] head_first_line_q;
  logic [            7:0] head_lines_q;
  logic                   head_cfg_q;
  logic                   head_type1_q;

  function automatic cst_e rel_cst(input rel_status_e status);
    case (status)
      REL_OK:      return ST_OK;
      REL_UR:      return ST_UR;
      REL_CRS:     return ST_CRS;
      REL_CA:      return ST_ERR;
      REL_POISON:  return ST_ERR;
      REL_TIMEOUT: return ST_ERR;
      default:     return ST_ERR;
    endcase
  endfunction

  assign h          = head_q[IDX_W-1:0];
  assign r_has      = (head_q != tail_q);
  assign r_addr     = r_fresh_q ? head_addr_q[11:0] : r_addr_q;
  assign r_alloc_ok = (r_off_q < head_lines_q);
  assign r_cont     = cut || rt_cont[h];

  // The line offset stays zero before the first beat and for a configuration
  // read, so it is added with no select in front of the ring lookup.
  assign r_line     = head_first_line_q + r_off_q;

  // Release bypass, so a line released this cycle can be read at once
  assign r_index    = r_line[LINE_W-1:0];
  assign r_rel_hit  = rel_valid && !cut && ((r_line - rel_line) < RING_LINE_W'(rel_lines));
  assign r_seen     = r_alloc_ok && (line_valid_q[r_index] || r_rel_hit);
  assign r_st       = line_valid_q[r_index] ? line_st[r_index] : rel_cst(rel_status);

  always_comb begin
    beat             = '0;
    beat.id          = head_id_q;
    beat.last        = (r_beat_q == head_len_q);
    beat.short_burst = (head_len_q <= AXI_LEN_W'(1'b1));
    beat.half        = r_addr[3];
    beat.cfg         = head_cfg_q;
    if (r_cont) begin
      beat.kind = resp_ones ? RK_ONES : RK_SLVERR;
    end else begin
      case (r_st)
        ST_OK:   beat.kind = RK_DATA;
        ST_UR:   beat.kind = head_cfg_q ? RK_ONES : RK_SLVERR;
        ST_ERR:  beat.kind = RK_SLVERR;
        ST_CRS:  beat.kind = RK_SLVERR;
        default: beat.kind = RK_SLVERR;
      endcase
    end
  end

  // A two-beat burst that spans two lines starts only once both are seen,
  // because it keeps R from its first beat to RLAST.
  assign r_pair_line = head_first_line_q + 1'b1;
  assign r_pair_seen = line_valid_q[r_pair_line[LINE_W-1:0]] ||
                       (rel_valid && !cut && ((r_pair_line - rel_line) < RING_LINE_W'(rel_lines)));
  assign r_pair_wait = (head_len_q == AXI_LEN_W'(1'b1)) && (r_beat_q == '0) &&
                       (head_lines_q == 8'd2) && !r_pair_seen;

  assign beat_valid = r_has && (r_cont || (r_seen && (r_st != ST_CRS) && !r_pair_wait));

  always_comb begin
    logic [BURST_OFF_W-1:0] step;
    logic [BURST_OFF_W-1:0] aligned;
    step          = BURST_OFF_W'(1'b1) << head_size_q;
    aligned       = {1'b0, r_addr} & ~(step - 1'b1);
    r_next        = aligned + step;
    r_line_change = !head_cfg_q && (r_next[12:4] != {1'b0, r_addr[11:4]});
  end

  // A line is freed when its last beat leaves, only if it was ever allocated
  assign r_free       = beat_take && (beat.last || r_line_change) && r_alloc_ok;
  assign r_retire     = beat_take && beat.last;
  assign ring_rd_en   = beat_take && (beat.kind == RK_DATA);
  assign ring_rd_line = r_line;

  // ===========================================================================
  // CRS retry of the head configuration read
  // ===========================================================================
  logic                   crs_seen;
  logic                   crs_again;
  logic [CRS_RETRY_W-1:0] crs_count_q;
  logic                   crs_wait_q;
  logic                   crs_due_q;

  assign crs_seen  = r_has && !r_cont && head_cfg_q && r_alloc_ok &&
                     line_valid_q[r_index] && (line_st[r_index] == ST_CRS);
  assign crs_again = (crs_count_q < crs_retry);
  assign rty_valid = crs_due_q && !cut;

  always_comb begin
    rty_req         = '0;
    rty_req.kind    = NP_CFGRD;
    rty_req.type1   = head_type1_q;
    rty_req.dw_addr = head_addr_q[63:2];
    rty_req.len     = 10'd1;
    rty_req.fbe     = head_be_q;
    rty_req.entry   = h;
    rty_req.line    = head_first_line_q;
    rty_req.bytes   = MRD_BYTES_W'(4);
    rty_req.vid     = (head_addr_q[11:2] == 10'd0) && (head_be_q[1:0] == 2'b11);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || r_retire || cut) begin
      crs_count_q <= '0;
      crs_wait_q  <= 1'b0;
      crs_due_q   <= 1'b0;
    end else begin
      if (crs_seen && crs_again) begin
        crs_count_q <= crs_count_q + 1'b1;
        crs_wait_q  <= 1'b1;
      end else if (crs_wait_q && tick) begin
        crs_wait_q <= 1'b0;
        crs_due_q  <= 1'b1;
      end
      if (rty_grant) begin
        crs_due_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Ring line progress
  // ===========================================================================
  logic [LINES-1:0] line_set;
  logic [LINES-1:0] line_clear;

  always_comb begin
    for (int i = 0; i < LINES; i++) begin
      line_set[i] = rel_valid && !cut &&
          ((LINE_W'($unsigned(i)) - rel_line[LINE_W-1:0]) < LINE_W'(rel_lines));
    end
    line_clear = '0;
    if (r_free || (crs_seen && crs_again)) begin
      line_clear[r_index] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid_q <= '0;
    end else begin
      line_valid_q <= (line_valid_q | line_set) & ~line_clear;
    end
  end

  // Retries exhausted turn the CRS into UR in place
  always_ff @(posedge clk) begin
    for (int i = 0; i < LINES; i++) begin
      if (line_set[i]) begin
        line_st[i] <= rel_cst(rel_status);
      end
    end
    if (crs_seen && !crs_again) begin
      line_st[r_index] <= ST_UR;
    end
  end

  // ===========================================================================
  // Pointers and per-entry state
  // ===========================================================================
  logic             issue_adv;
  logic [PTR_W-1:0] issue_next;
  logic [IDX_W-1:0] ent_next;
  logic             issue_fill;
  logic [PTR_W-1:0] head_next;
  logic [IDX_W-1:0] h_next;
  logic             head_fill;
  logic             head_split;
  logic [      7:0] spl_lines_next;

  assign issue_adv      = spl_skip || (spl_grant && spl_done);
  assign issue_next     = issue_q + PTR_W'(issue_adv);
  assign ent_next       = ent + 1'b1;
  assign head_next      = head_q + PTR_W'(r_retire);
  assign h_next         = head_next[IDX_W-1:0];
  assign spl_lines_next = rt_lines[ent] + 8'(spl_nlines);

  // An allocation or a grant into the entry that is at issue_q or head_q next
  // cycle is copied from the inputs, because the table takes the same write
  // only at that edge.
  assign issue_fill     = alloc_fire && (tail_q == issue_next);
  assign head_fill      = alloc_fire && (tail_q == head_next);
  assign head_split     = spl_grant && (issue_q == head_next);

  // Issue entry copy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_addr_q  <= '0;
      issue_end_q   <= '0;
      issue_be_q    <= '0;
      issue_cfg_q   <= 1'b0;
      issue_type1_q <= 1'b0;
      spl_cur_q     <= '0;
    end else if (issue_fill) begin
      issue_addr_q  <= alloc_addr[63:2];
      issue_end_q   <= alloc_end;
      issue_be_q    <= alloc_be;
      issue_cfg_q   <= alloc_cfg;
      issue_type1_q <= alloc_type1;
      spl_cur_q     <= {1'b0, alloc_addr[11:0]};
    end else if (issue_adv) begin
      issue_addr_q  <= rt_addr[ent_next][63:2];
      issue_end_q   <= rt_end[ent_next];
      issue_be_q    <= rt_be[ent_next];
      issue_cfg_q   <= rt_cfg[ent_next];
      issue_type1_q <= rt_type1[ent_next];
      spl_cur_q     <= {1'b0, rt_addr[ent_next][11:0]};
    end else if (spl_grant) begin
      spl_cur_q <= spl_mend;
    end
  end

  // Head entry copy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_id_q         <= '0;
      head_addr_q       <= '0;
      head_len_q        <= '0;
      head_size_q       <= '0;
      head_be_q         <= '0;
      head_first_line_q <= '0;
      head_lines_q      <= '0;
      head_cfg_q        <= 1'b0;
      head_type1_q      <= 1'b0;
    end else begin
      if (head_fill) begin
        head_id_q         <= alloc_id;
        head_addr_q       <= alloc_addr;
        head_len_q        <= alloc_len;
        head_size_q       <= alloc_size;
        head_be_q         <= alloc_be;
        head_first_line_q <= rt_first_line[h_next];
        head_lines_q      <= '0;
        head_cfg_q        <= alloc_cfg;
        head_type1_q      <= alloc_type1;
      end else if (r_retire) begin
        head_id_q         <= rt_id[h_next];
        head_addr_q       <= rt_addr[h_next];
        head_len_q        <= rt_len[h_next];
        head_size_q       <= rt_size[h_next];
        head_be_q         <= rt_be[h_next];
        head_first_line_q <= rt_first_line[h_next];
        head_lines_q      <= rt_lines[h_next];
        head_cfg_q        <= rt_cfg[h_next];
        head_type1_q      <= rt_type1[h_next];
      end

      if (head_split) begin
        head_lines_q <= spl_lines_next;
        if (spl_fresh_q) begin
          head_first_line_q <= alloc_line;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q       <= '0;
      issue_q      <= '0;
      head_q       <= '0;
      spl_fresh_q  <= 1'b1;
      ring_alloc_q <= '0;
      ring_free_q  <= '0;
      r_fresh_q    <= 1'b1;
      r_addr_q     <= '0;
      r_off_q      <= '0;
      r_beat_q     <= '0;
      owed_q       <= '0;
      rt_cfg       <= '0;
      rt_type1     <= '0;
      rt_cont      <= '0;
      for (int i = 0; i < DEPTH; i++) begin
        rt_first_line[i] <= '0;
        rt_lines[i]      <= '0;
      end
    end else begin
      // Allocation
      if (alloc_fire) begin
        tail_q                      <= tail_q + 1'b1;
        rt_cfg[tail_q[IDX_W-1:0]]   <= alloc_cfg;
        rt_type1[tail_q[IDX_W-1:0]] <= alloc_type1;
        rt_lines[tail_q[IDX_W-1:0]] <= '0;
      end

      // Sticky contained mark, new entries start clear
      for (int i = 0; i < DEPTH; i++) begin
        if (alloc_fire && (tail_q[IDX_W-1:0] == IDX_W'($unsigned(i)))) begin
          rt_cont[i] <= 1'b0;
        end else if (cut && rt_live[i]) begin
          rt_cont[i] <= 1'b1;
        end
      end

      // Splitter progress
      if (spl_grant) begin
        ring_alloc_q  <= ring_alloc_q + RPTR_W'(spl_nlines);
        rt_lines[ent] <= spl_lines_next;
        if (spl_fresh_q) begin
          rt_first_line[ent] <= alloc_line;
        end
      end
      if (issue_adv) begin
        spl_fresh_q <= 1'b1;
      end else if (spl_grant) begin
        spl_fresh_q <= 1'b0;
      end
      issue_q <= issue_next;

      // R progress
      if (beat_take) begin
        r_fresh_q <= 1'b0;
        r_addr_q  <= r_next[11:0];
        r_off_q   <= r_off_q + 8'(r_line_change);
        r_beat_q  <= r_beat_q + 1'b1;
      end
      if (r_retire) begin
        head_q    <= head_q + 1'b1;
        r_fresh_q <= 1'b1;
        r_off_q   <= '0;
        r_beat_q  <= '0;
      end
      if (r_free) begin
        ring_free_q <= ring_free_q + 1'b1;
      end

      // Owed beats
      owed_q <= owed_q + (alloc_fire ? OWED_W'(alloc_len) + 1'b1 : '0) - OWED_W'(beat_done);
    end
  end

endmodule
