// =============================================================================
// snd_host_rd_fv.sv
// Proof harness of one host read table
// =============================================================================

module snd_host_rd_fv
  import snd_pkg::*;
  import snd_host_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,

  // Port state and modes
  input logic                   cut,
  input logic                   resp_ones,
  input mrrs_e                  mrrs,
  input logic [CRS_RETRY_W-1:0] crs_retry,
  input logic                   tick,

  // Allocation and lookup
  input logic                   alloc_valid,
  input logic [HOST_ID_W-1:0]   alloc_id,
  input logic [63:0]            alloc_addr,
  input logic [AXI_LEN_W-1:0]   alloc_len,
  input logic [2:0]             alloc_size,
  input logic                   alloc_cfg,
  input logic                   alloc_type1,
  input logic [HOST_ID_W-1:0]   query_id,

  // Grants, releases and R beats
  input logic                   spl_grant,
  input logic                   rty_grant,
  input logic                   rel_valid,
  input rel_status_e            rel_status,
  input logic [RING_LINE_W-1:0] rel_line,
  input logic [RING_SPAN_W-1:0] rel_lines,
  input logic                   beat_take,
  input logic                   beat_done
);

  // Reduced table and ring, so that both fill and wrap
`ifdef SND_FV_SHIPPED
  localparam int DEPTH   = RT_DEPTH;
  localparam int LINES   = RING_LINES;
`else
  localparam int DEPTH   = 4;
  localparam int LINES   = 16;
`endif
  localparam int IDX_W   = $clog2(DEPTH);
  localparam int PTR_W   = IDX_W + 1;
  localparam int STAMP_W = IDX_W + 2;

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

  snd_host_rd #(
    .DEPTH (DEPTH),
    .LINES (LINES)
  ) u_rd (
    .clk          (clk),
    .rst_n        (rst_n),
    .cut          (cut),
    .resp_ones    (resp_ones),
    .mrrs         (mrrs),
    .crs_retry    (crs_retry),
    .tick         (tick),
    .alloc_valid  (alloc_valid),
    .alloc_id     (alloc_id),
    .alloc_addr   (alloc_addr),
    .alloc_len    (alloc_len),
    .alloc_size   (alloc_size),
    .alloc_cfg    (alloc_cfg),
    .alloc_type1  (alloc_type1),
    .alloc_ready  (alloc_ready),
    .owed         (owed),
    .query_id     (query_id),
    .id_hit       (id_hit),
    .spl_valid    (spl_valid),
    .spl_req      (spl_req),
    .spl_grant    (spl_grant),
    .rty_valid    (rty_valid),
    .rty_req      (rty_req),
    .rty_grant    (rty_grant),
    .rel_valid    (rel_valid),
    .rel_status   (rel_status),
    .rel_line     (rel_line),
    .rel_lines    (rel_lines),
    .ring_rd_en   (ring_rd_en),
    .ring_rd_line (ring_rd_line),
    .beat_valid   (beat_valid),
    .beat         (beat),
    .beat_take    (beat_take),
    .beat_done    (beat_done),
    .empty        (empty)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // The NP unit grants only what is offered, and the R arbiter takes only
  // an offered beat.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (!spl_grant || spl_valid);
    assume (!rty_grant || rty_valid);
    assume (!beat_take || beat_valid);

    // Requests as the decoder lets them through: bursts of at most the bus
    // width and single-beat ECAM accesses
    if (alloc_valid) begin
      assume (alloc_size <= 3'd3);
      if (alloc_cfg) begin
        assume ((alloc_len == '0) && (alloc_size <= 3'd2));
      end
    end
  end

  // ===========================================================================
  // Own record of the table
  // ===========================================================================
  // Each entry keeps the ID, length and allocation number it was taken with,
  // whether its requests are all issued, and whether containment met it.
  logic                 alloc_fire;
  logic                 retire;
  logic [IDX_W-1:0]     tail_idx;
  logic [IDX_W-1:0]     head_idx;
  logic [IDX_W-1:0]     issue_idx;
  logic [DEPTH-1:0]     live;
  logic [DEPTH-1:0]     issued;
  logic [DEPTH-1:0]     met_cut;
  logic [HOST_ID_W-1:0] id       [DEPTH];
  logic [AXI_LEN_W-1:0] len      [DEPTH];
  logic [STAMP_W-1:0]   stamp    [DEPTH];
  logic [STAMP_W-1:0]   next_in;
  logic [STAMP_W-1:0]   next_out;
  logic [AXI_LEN_W-1:0] beats;

  assign alloc_fire = alloc_valid && alloc_ready;
  assign retire     = beat_take && beat.last;
  assign tail_idx   = u_rd.tail_q[IDX_W-1:0];
  assign head_idx   = u_rd.head_q[IDX_W-1:0];
  assign issue_idx  = u_rd.issue_q[IDX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live     <= '0;
      issued   <= '0;
      met_cut  <= '0;
      next_in  <= '0;
      next_out <= '0;
      beats    <= '0;
    end else begin
      if (cut) begin
        met_cut <= met_cut | live;
      end
      if (u_rd.issue_adv) begin
        issued[issue_idx] <= 1'b1;
      end
      if (beat_take) begin
        beats <= beats + 1'b1;
      end
      if (retire) begin
        live[head_idx] <= 1'b0;
        next_out       <= next_out + 1'b1;
        beats          <= '0;
      end
      if (alloc_fire) begin
        live[tail_idx]    <= 1'b1;
        issued[tail_idx]  <= 1'b0;
        met_cut[tail_idx] <= 1'b0;
        id[tail_idx]      <= alloc_id;
        len[tail_idx]     <= alloc_len;
        stamp[tail_idx]   <= next_in;
        next_in           <= next_in + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Each entry answered exactly once, in order
  // ===========================================================================
  logic [PTR_W-1:0] count;
  logic [PTR_W-1:0] unissued;

  assign count    = u_rd.tail_q - u_rd.head_q;
  assign unissued = u_rd.tail_q - u_rd.issue_q;

  // Byte offset of the head's next beat, past 4 KB for a burst that crosses it
  logic [12:0] r_pos;

  assign r_pos = (13'(u_rd.rt_addr[head_idx][11:0]) & ~((13'd1 << u_rd.rt_size[head_idx]) - 13'd1)) +
                 (13'(beats) << u_rd.rt_size[head_idx]);

  always_comb begin
    if (started && rst_n) begin
      // Allocation into a free entry only
      if (alloc_fire) begin
        assert (!live[tail_idx]);
      end

      // Beats of a live entry, with its ID, last on its final beat
      if (beat_valid) begin
        assert (live[head_idx]);
        assert (beat.id == id[head_idx]);
        assert (beat.last == (beats == len[head_idx]));
      end

      // Entries answered in allocation order
      if (retire) begin
        assert (stamp[head_idx] == next_out);
      end

      // Requests only for an entry not yet issued and not contained
      if (spl_valid) begin
        assert (live[issue_idx] && !issued[issue_idx] && !met_cut[issue_idx] && !cut);
        assert (spl_req.entry == RT_IDX_W'(issue_idx));
      end
      if (rty_valid) begin
        assert (live[head_idx] && !met_cut[head_idx] && (rty_req.entry == RT_IDX_W'(head_idx)));
      end

      // An entry that met containment answers with the contained response
      if (beat_valid && (met_cut[head_idx] || cut)) begin
        assert (beat.kind == (resp_ones ? RK_ONES : RK_SLVERR));
      end

      // Table state against the record
      assert (count <= PTR_W'(DEPTH));
      assert (unissued <= count);
      assert (empty == (live == '0));
      assert (alloc_ready == (live != '1));
      assert (next_in - next_out == STAMP_W'(count));
      for (int i = 0; i < DEPTH; i++) begin
        assert (live[i] == u_rd.rt_live[i]);
        if (live[i]) begin
          assert (u_rd.rt_id[i] == id[i]);
          assert (u_rd.rt_len[i] == len[i]);
          assert (stamp[i] == STAMP_W'(next_out + STAMP_W'(IDX_W'(IDX_W'(i) - head_idx))));
          assert (issued[i] == (IDX_W'(IDX_W'(i) - head_idx) < (count - unissued)));
          assert (!met_cut[i] || u_rd.rt_cont[i]);
          assert (!u_rd.rt_cont[i] || met_cut[i]);
        end
      end
      if (u_rd.crs_wait_q || u_rd.crs_due_q) begin
        assert ((count != '0) && !met_cut[head_idx]);
      end
      assert (u_rd.r_beat_q == beats);

      // Burst shape and splitter progress, so that the head cannot retire
      // before its last request is granted
      for (int i = 0; i < DEPTH; i++) begin
        if (live[i]) begin
          assert (u_rd.rt_size[i] <= 3'd3);
          assert (u_rd.rt_end[i] == ((13'(u_rd.rt_addr[i][11:0]) & ~((13'd1 << u_rd.rt_size[i]) - 13'd1)) +
                                     ((13'(u_rd.rt_len[i]) + 13'd1) << u_rd.rt_size[i])));
          if (u_rd.rt_cfg[i]) begin
            assert ((u_rd.rt_len[i] == '0) && (u_rd.rt_size[i] <= 3'd2));
          end
          if (!issued[i] && (IDX_W'(i) != issue_idx)) begin
            assert (u_rd.rt_lines[i] == '0);
          end
        end
      end
      if (unissued == '0) begin
        assert (u_rd.spl_fresh_q);
      end else begin
        if (u_rd.spl_fresh_q) begin
          assert (u_rd.rt_lines[issue_idx] == '0);
        end else begin
          assert (!u_rd.rt_cfg[issue_idx]);
          assert (u_rd.spl_cur_q[3:0] == 4'd0);
          assert (u_rd.spl_cur_q > 13'(u_rd.rt_addr[issue_idx][11:0]));
          assert (u_rd.spl_cur_q < u_rd.rt_end[issue_idx]);
          assert (u_rd.rt_lines[issue_idx] == 8'(u_rd.spl_cur_q[12:4] - 9'(u_rd.rt_addr[issue_idx][11:4])));
        end
      end
      if (count == '0) begin
        assert (u_rd.r_fresh_q);
      end
      if ((count != '0) && (unissued == count) && !u_rd.rt_cont[head_idx]) begin
        if (u_rd.r_fresh_q) begin
          assert (beats == '0);
        end else if (!u_rd.rt_cfg[head_idx]) begin
          assert (u_rd.r_addr_q == r_pos[11:0]);
          assert (u_rd.r_off_q == 8'(r_pos[12:4] - 9'(u_rd.rt_addr[head_idx][11:4])));
          assert (u_rd.r_off_q <= u_rd.rt_lines[head_idx]);
        end
      end
      assert ((count != '0) || (beats == '0));
      assert (beats <= len[head_idx] || (count == '0));
    end
  end

`ifdef SND_FV_COVER
  // ===========================================================================
  // Reach of the reduced table
  // ===========================================================================
  logic wrapped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wrapped <= 1'b0;
    end else if (retire && (u_rd.head_q == PTR_W'(DEPTH - 1))) begin
      wrapped <= 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      cover (count == PTR_W'(DEPTH));
      cover (retire && !met_cut[head_idx] && (beat.kind == RK_DATA) && (len[head_idx] != '0));
      cover (retire && met_cut[head_idx] && issued[head_idx]);
      cover (u_rd.issue_adv && u_rd.spl_skip);
      cover (rty_valid && rty_grant);
      cover (wrapped && (count == PTR_W'(DEPTH)));
    end
  end

`endif
endmodule
