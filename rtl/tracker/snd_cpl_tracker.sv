// =============================================================================
// snd_cpl_tracker.sv
// Tags, completion ring, reassembly checks and timers
// =============================================================================

module snd_cpl_tracker
  import snd_pkg::*;
#(
    parameter int PORT      = 0,
    parameter int NUM_TAGS  = NUM_TAG_VALUES,
    parameter int IN_FLIGHT = TAGS_IN_FLIGHT,
    parameter int TIMER_W   = TICK_COUNT_W
) (
    input logic clk,
    input logic rst_n,

    snd_cfg_if.unit cfg,
    snd_ctl_if.unit ctl,

    snd_tag_if.trk   tag,
    snd_rxc_if.dst   rxc,
    snd_txnp_if.dst  txnp,
    snd_fence_if.dst fence,

           snd_err_if.src err,
    output logic          idle
);

  localparam int TAGS = NUM_TAGS;
  localparam int TAG_BITS = $clog2(NUM_TAGS);
  localparam int COUNT_W = $clog2(IN_FLIGHT + 1);
  localparam int FREE_W = $clog2(TAGS + 1);
  localparam int LEN_W = 11;
  localparam int BC_W = 12;
  localparam int BYTES_W = 13;
  localparam int LOWER_W = 7;
  localparam int DW_IDX_W = 11;
  localparam int SPAN_W = 7;

  localparam logic [MRD_BYTES_W-1:0] CFG_BYTES = MRD_BYTES_W'(4);
  localparam logic [COUNT_W-1:0] MAX_IN_FLIGHT = COUNT_W'(IN_FLIGHT);
  localparam logic [DW_IDX_W-1:0] BEAT_DWS = DW_IDX_W'(TLP_KEEP_W);
  localparam logic [31:0] CRS_VID_DATA = 32'hFFFF_0001;

  typedef logic [TAGS-1:0] tag_vec_t;

  // Later of two stamps in modulo order
  function automatic logic [SEQ_W-1:0] later_stamp(input logic [SEQ_W-1:0] older,
                                                   input logic [SEQ_W-1:0] newer);
    return seq_reached(newer, older) ? newer : older;
  endfunction

  // ===========================================================================
  // Port modes and tick count
  // ===========================================================================
  logic [       15:0] req_id;
  logic               crs_vis;
  logic [  CTO_W-1:0] cto_us;
  logic [  SEQ_W-1:0] retired;
  logic [TIMER_W-1:0] tick_count;
  logic [TIMER_W-1:0] next_deadline;

  assign req_id        = cfg.port[PORT].req_id;
  assign crs_vis       = cfg.port[PORT].crs_vis;
  assign cto_us        = cfg.port[PORT].cto_us;
  assign retired       = fence.retired;
  assign next_deadline = tick_count + TIMER_W'(cto_us) + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count <= '0;
    end else if (cfg.tick) begin
      tick_count <= tick_count + 1'b1;
    end
  end

  // ===========================================================================
  // Per-tag table
  // ===========================================================================
  // Request state, reset
  tag_vec_t                      inflight;
  tag_vec_t                      live;
  tag_vec_t                      timer_on;
  tag_vec_t                      quarantine;
  tag_vec_t                      flush_wait;
  tag_vec_t                      pend;
  tag_vec_t                      pend_met;
  tag_vec_t                      pend_last;

  // Request fields, written at allocation
  tag_vec_t                      is_cfg;
  tag_vec_t                      is_write;
  tag_vec_t                      is_vid;
  logic        [   RT_IDX_W-1:0] entry           [TAGS];
  logic        [MRD_BYTES_W-1:0] remain          [TAGS];
  logic        [    LOWER_W-1:0] lower           [TAGS];
  logic        [RING_LINE_W-1:0] next_line       [TAGS];
  logic        [RING_LINE_W-1:0] end_line        [TAGS];
  logic        [RING_LINE_W-1:0] rel_from        [TAGS];
  logic        [    TIMER_W-1:0] deadline        [TAGS];
  rel_status_e                   pend_status     [TAGS];
  logic        [      SEQ_W-1:0] pend_stamp      [TAGS];

  // Next state of the control bits
  tag_vec_t                      live_next;
  tag_vec_t                      inflight_next;
  tag_vec_t                      timer_next;
  tag_vec_t                      quarantine_next;
  tag_vec_t                      flush_wait_next;
  tag_vec_t                      pend_next;

  // ===========================================================================
  // Allocation
  // ===========================================================================
  logic                          free_not_empty;
  logic        [   TAG_BITS-1:0] free_head;
  tag_vec_t                      free_held;
  logic        [     FREE_W-1:0] free_count;
  tag_vec_t                      free_hold;
  logic        [    COUNT_W-1:0] inflight_count;
  logic                          alloc_fire;
  tag_vec_t                      alloc_hit;
  logic        [     SPAN_W-1:0] alloc_span;
  logic        [RING_LINE_W-1:0] alloc_end;

  assign tag.alloc_ready = free_not_empty && (inflight_count < MAX_IN_FLIGHT);
  assign alloc_fire      = tag.alloc_valid && tag.alloc_ready;
  assign alloc_hit       = alloc_fire ? (tag_vec_t'(1) << free_head) : '0;
  assign free_hold       = inflight | quarantine | flush_wait;

  always_comb begin
    tag.alloc_tag               = '0;
    tag.alloc_tag[TAG_BITS-1:0] = free_head;
  end

  // Ring lines from the 16-byte aligned start to the last byte
  assign alloc_span = SPAN_W'((11'(tag.alloc_lower[3:0]) + 11'(tag.alloc_bytes) + 11'd15) >> 4);
  assign alloc_end  = tag.alloc_line + (tag.alloc_cfg ? RING_LINE_W'(1) : RING_LINE_W'(alloc_span));

  snd_cpl_free_list #(
      .VALUES(TAGS)
  ) u_free_list (
      .clk      (clk),
      .rst_n    (rst_n),
      .pop      (alloc_fire),
      .not_empty(free_not_empty),
      .head     (free_head),
      .hold     (free_hold),
      .held     (free_held),
      .count    (free_count)
  );

  // ===========================================================================
  // Header check and tag lookup on the first beat
  // ===========================================================================
  logic                          beat;
  logic                          sop_beat;
  logic                          eop_beat;
  logic        [   TAG_BITS-1:0] sop_tag;
  logic        [            7:0] sop_tag_field;
  fmt_type_t                     sop_fmt_type;
  logic        [            2:0] sop_cpl_status;
  logic        [       BC_W-1:0] sop_bc;
  logic        [    LOWER_W-1:0] sop_la;
  logic        [      LEN_W-1:0] sop_len;
  logic        [    BYTES_W-1:0] sop_carried;
  logic        [    BYTES_W-1:0] sop_last_len;
  logic                          sop_is_last;
  logic                          sop_rcb_ok;
  logic                          sop_size_ok;
  logic                          sop_format_ok;
  logic                          sop_expected;
  logic                          sop_header_ok;
  logic                          sop_finish;
  rel_status_e                   sop_status;
  logic                          sop_data_wr;
  logic                          sop_crs_fill;
  logic        [RING_LINE_W-1:0] sop_next_line;
  logic        [MRD_BYTES_W-1:0] sop_remain;
  logic        [    LOWER_W-1:0] sop_lower;

  assign beat           = rxc.valid;
  assign sop_beat       = rxc.valid && rxc.sop;
  assign eop_beat       = rxc.valid && rxc.eop;

  assign sop_tag_field  = hdr_cpl_tag(rxc.hdr);
  assign sop_tag        = sop_tag_field[TAG_BITS-1:0];
  assign sop_fmt_type   = hdr_fmt_type(rxc.hdr);
  assign sop_cpl_status = hdr_cpl_status(rxc.hdr);
  assign sop_bc         = hdr_cpl_byte_count(rxc.hdr);
  assign sop_la         = hdr_cpl_lower_addr(rxc.hdr);
  assign sop_len        = {(hdr_length(rxc.hdr) == '0), hdr_length(rxc.hdr)};

  // Payload bytes from the lower address, and the length a last one needs
  assign sop_carried    = {sop_len, 2'b00} - BYTES_W'(sop_la[1:0]);
  assign sop_last_len   = (BYTES_W'(sop_la[1:0]) + BYTES_W'(sop_bc) + BYTES_W'(2'b11)) >> 2;
  assign sop_is_last    = (sop_carried >= BYTES_W'(sop_bc));

  // A completion that is not the last ends on a 64-byte boundary, the least
  // RCB of a completer. The port's RCB field applies only to the completions
  // the block sends.
  assign sop_rcb_ok     = ((sop_la[5:2] + sop_len[3:0]) == 4'd0);

  assign sop_size_ok    = sop_is_last ? (BYTES_W'(sop_len) == sop_last_len) : sop_rcb_ok;

  // A request is in flight from its first beat accepted on TX to its end,
  // which is exactly while its timer runs. An allocated tag whose request
  // has not been sent answers no completion.
  always_comb begin
    sop_expected = timer_on[sop_tag] && (sop_tag_field[7:TAG_BITS] == '0) &&
        (hdr_cpl_req_id(rxc.hdr) == req_id) && ((sop_fmt_type == FT_CPL) || (sop_fmt_type == FT_CPLD));
    sop_format_ok = 1'b1;
    sop_header_ok = 1'b1;
    sop_finish = 1'b1;
    sop_status = REL_UR;
    sop_data_wr = 1'b0;
    sop_crs_fill = 1'b0;
    sop_next_line = end_line[sop_tag];
    sop_remain = '0;
    sop_lower = '0;

    case (sop_cpl_status)
      CPL_SC: begin
        sop_status = REL_OK;
        sop_format_ok = is_write[sop_tag] ? (sop_fmt_type == FT_CPL) : (sop_fmt_type == FT_CPLD);
        sop_header_ok = sop_format_ok && (sop_bc == BC_W'(remain[sop_tag])) &&
                        (sop_la == lower[sop_tag]) && (is_write[sop_tag] || sop_size_ok);
        sop_finish = is_write[sop_tag] || sop_is_last;
        sop_data_wr = sop_expected && sop_header_ok && !is_write[sop_tag];
        if (!sop_finish) begin
          sop_next_line = next_line[sop_tag] + RING_LINE_W'((DW_IDX_W'(sop_la[3:2]) + sop_len) >> 2);
          sop_remain    = remain[sop_tag] - MRD_BYTES_W'(sop_carried);
          sop_lower     = {sop_la[6:2] + sop_len[4:0], 2'b00};
        end
      end
      CPL_CRS: begin
        // Configuration requests only, Vendor ID reads may see 0001h
        sop_header_ok = is_cfg[sop_tag];
        if (is_vid[sop_tag] && crs_vis) begin
          sop_status   = REL_OK;
          sop_crs_fill = sop_expected && sop_header_ok;
        end else begin
          sop_status = REL_CRS;
        end
      end
      CPL_CA: begin
        sop_status = REL_CA;
      end
      default: begin
        // UR and every reserved status
        sop_status = REL_UR;
      end
    endcase
  end

  // ===========================================================================
  // Completion in progress
  // ===========================================================================
  logic        [   TAG_BITS-1:0] cur_tag;
  logic        [  TLP_HDR_W-1:0] cur_hdr;
  logic                          cur_alive;
  logic                          cur_header_ok;
  logic                          cur_finish;
  rel_status_e                   cur_status;
  logic        [RING_LINE_W-1:0] cur_next_line;
  logic        [MRD_BYTES_W-1:0] cur_remain;
  logic        [    LOWER_W-1:0] cur_lower;
  logic                          cur_data_wr;
  logic        [RING_LINE_W-1:0] cur_beat_line;
  logic        [            1:0] cur_rot;
  logic        [      LEN_W-1:0] cur_len;
  logic        [   DW_IDX_W-1:0] cur_dw;

  // Values seen at the last beat, from this beat or from the first one
  logic        [   TAG_BITS-1:0] e_tag;
  logic                          e_alive;
  logic                          e_header_ok;
  logic                          e_finish;
  rel_status_e                   e_status;
  logic        [RING_LINE_W-1:0] e_next_line;
  logic        [MRD_BYTES_W-1:0] e_remain;
  logic        [    LOWER_W-1:0] e_lower;

  always_comb begin
    if (rxc.sop) begin
      e_tag       = sop_tag;
      e_alive     = sop_expected;
      e_header_ok = sop_header_ok;
      e_finish    = sop_finish;
      e_status    = sop_status;
      e_next_line = sop_next_line;
      e_remain    = sop_remain;
      e_lower     = sop_lower;
    end else begin
      e_tag       = cur_tag;
      e_alive     = cur_alive;
      e_header_ok = cur_header_ok;
      e_finish    = cur_finish;
      e_status    = cur_status;
      e_next_line = cur_next_line;
      e_remain    = cur_remain;
      e_lower     = cur_lower;
    end
  end

  // A tag that ends before the last beat makes the completion unexpected
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_alive   <= 1'b0;
      cur_data_wr <= 1'b0;
    end else if (eop_beat) begin
      cur_alive   <= 1'b0;
      cur_data_wr <= 1'b0;
    end else if (sop_beat) begin
      cur_alive   <= sop_expected && live_next[sop_tag];
      cur_data_wr <= sop_data_wr;
    end else begin
      cur_alive <= cur_alive && live_next[cur_tag];
    end
  end

  always_ff @(posedge clk) begin
    if (sop_beat) begin
      cur_tag       <= sop_tag;
      cur_hdr       <= rxc.hdr;
      cur_header_ok <= sop_header_ok;
      cur_finish    <= sop_finish;
      cur_status    <= sop_status;
      cur_next_line <= sop_next_line;
      cur_remain    <= sop_remain;
      cur_lower     <= sop_lower;
      cur_rot       <= sop_la[3:2];
      cur_len       <= sop_len;
    end
  end

  // ===========================================================================
  // Ring write at the address lanes
  // ===========================================================================
  logic                   ring_wr_en;
  logic [RING_LINE_W-1:0] ring_wr_line;
  logic [            1:0] ring_wr_rot;
  logic [ TLP_KEEP_W-1:0] ring_wr_keep;
  logic [ TLP_DATA_W-1:0] ring_wr_data;
  logic [   DW_IDX_W-1:0] beat_dw;
  logic [      LEN_W-1:0] beat_len;

  always_comb begin
    ring_wr_data = rxc.data;
    if (rxc.sop) begin
      ring_wr_en   = sop_beat && (sop_data_wr || sop_crs_fill);
      ring_wr_line = next_line[sop_tag];
      ring_wr_rot  = sop_crs_fill ? 2'd0 : sop_la[3:2];
      beat_dw      = '0;
      beat_len     = sop_len;
    end else begin
      ring_wr_en   = beat && cur_data_wr && cur_alive;
      ring_wr_line = cur_beat_line;
      ring_wr_rot  = cur_rot;
      beat_dw      = cur_dw;
      beat_len     = cur_len;
    end

    // Beats past the header length never reach the ring
    for (int lane = 0; lane < TLP_KEEP_W; lane++) begin
      ring_wr_keep[lane] = rxc.keep[lane] && ((beat_dw + DW_IDX_W'($unsigned(lane))) < beat_len);
    end

    if (rxc.sop && sop_crs_fill) begin
      ring_wr_keep = TLP_KEEP_W'(1);
      ring_wr_data = TLP_DATA_W'(CRS_VID_DATA);
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      cur_beat_line <= ring_wr_line + 1'b1;
      cur_dw        <= beat_dw + BEAT_DWS;
    end
  end

  snd_cpl_ring u_ring (
      .clk    (clk),
      .wr_en  (ring_wr_en),
      .wr_line(ring_wr_line),
      .wr_rot (ring_wr_rot),
      .wr_keep(ring_wr_keep),
      .wr_data(ring_wr_data),
      .rd_en  (tag.ring_rd_en),
      .rd_line(tag.ring_rd_line),
      .rd_data(tag.ring_rd_data)
  );

  // ===========================================================================
  // Acceptance at the last beat
  // ===========================================================================
  logic                          acc_valid;
  logic                          acc_finish;
  rel_status_e                   acc_status;
  logic        [RING_LINE_W-1:0] acc_next_line;
  logic                          unexpected;
  logic                          malformed;
  tag_vec_t                      acc_hit;

  assign acc_valid     = eop_beat && !rxc.bad && e_alive && e_header_ok;
  assign unexpected    = eop_beat && !rxc.bad && !e_alive;
  assign malformed     = eop_beat && !rxc.bad && e_alive && !e_header_ok;
  assign acc_finish    = e_finish || rxc.poison;
  assign acc_status    = rxc.poison ? REL_POISON : e_status;
  assign acc_next_line = rxc.poison ? end_line[e_tag] : e_next_line;
  assign acc_hit       = acc_valid ? (tag_vec_t'(1) << e_tag) : '0;

  // ===========================================================================
  // Release of registered pending releases
  // ===========================================================================
  // The arbiter sees flops only. A completion accepted in this cycle goes out
  // through the bypass below, which keeps the rxc header checks off the
  // arbiter and its wide select.
  tag_vec_t                deadline_hit;
  tag_vec_t                expiring;
  tag_vec_t                pend_ready;
  tag_vec_t                grant;
  logic                    grant_valid;
  logic     [TAG_BITS-1:0] grant_tag;
  logic                    grant_last;

  always_comb begin
    for (int i = 0; i < TAGS; i++) begin
      deadline_hit[i] = (deadline[i] == tick_count);
      expiring[i]     = timer_on[i] && deadline_hit[i];
      pend_ready[i]   = pend[i] && (pend_met[i] || seq_reached(retired, pend_stamp[i]));
    end
  end

  snd_rr_arb #(
      .N(TAGS)
  ) u_rel_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (pend_ready & ~{TAGS{ctl.flush}}),
      .advance(1'b1),
      .grant  (grant)
  );

  assign grant_valid = (pend_ready != '0) && !ctl.flush;
  assign grant_last  = grant_valid && pend_last[grant_tag];

  always_comb begin
    grant_tag = '0;
    for (int i = 0; i < TAGS; i++) begin
      if (grant[i]) begin
        grant_tag = TAG_BITS'($unsigned(i));
      end
    end
  end

  // Merge with the tag's pending release
  logic                    old_valid;
  logic                    old_unmet;
  logic        [SEQ_W-1:0] acc_stamp;
  logic                    acc_met;
  rel_status_e             acc_merged_status;

  assign old_valid = pend[e_tag];
  assign old_unmet = old_valid && !pend_ready[e_tag];

  always_comb begin
    if (!old_unmet) begin
      acc_stamp = rxc.stamp;
    end else if (rxc.no_wait) begin
      acc_stamp = pend_stamp[e_tag];
    end else begin
      acc_stamp = later_stamp(pend_stamp[e_tag], rxc.stamp);
    end
    acc_met = (rxc.no_wait && !old_unmet) || seq_reached(retired, acc_stamp);

    if (acc_status != REL_OK) begin
      acc_merged_status = acc_status;
    end else if (old_valid) begin
      acc_merged_status = pend_status[e_tag];
    end else begin
      acc_merged_status = REL_OK;
    end
  end

  // ===========================================================================
  // Bypass of the accepted completion
  // ===========================================================================
  // Taken only when no pending release is granted. A completion whose tag
  // expires in the same cycle stays pending, so the expiry merges with it.
  logic     bypass;
  tag_vec_t bypass_hit;

  assign bypass     = acc_valid && acc_met && !(expiring[e_tag] && !acc_finish) && !grant_valid && !ctl.flush;
  assign bypass_hit = bypass ? (tag_vec_t'(1) << e_tag) : '0;

  // Release as loaded into the output register
  logic                sel_valid;
  logic [TAG_BITS-1:0] sel_tag;
  logic                sel_last;

  assign sel_valid = grant_valid || bypass;
  assign sel_tag   = grant_valid ? grant_tag : e_tag;
  assign sel_last  = grant_last || (bypass && acc_finish);

  // ===========================================================================
  // Pending releases after release, acceptance and expiry
  // ===========================================================================
  tag_vec_t                      timeout;
  tag_vec_t                      cand_valid;
  tag_vec_t                      cand_met;
  tag_vec_t                      cand_last;
  rel_status_e                   cand_status   [TAGS];
  logic        [      SEQ_W-1:0] cand_stamp    [TAGS];
  logic        [RING_LINE_W-1:0] cand_next_line[TAGS];

  always_comb begin
    for (int i = 0; i < TAGS; i++) begin
      // Pending release that stays
      cand_valid[i]     = pend[i] && !grant[i];
      cand_met[i]       = pend_ready[i];
      cand_last[i]      = pend_last[i];
      cand_status[i]    = pend_status[i];
      cand_stamp[i]     = pend_stamp[i];
      cand_next_line[i] = next_line[i];

      // Accepted completion, behind the lines granted in this cycle
      if (acc_hit[i]) begin
        cand_valid[i]     = !bypass_hit[i];
        cand_met[i]       = acc_met;
        cand_last[i]      = acc_finish;
        cand_status[i]    = acc_merged_status;
        cand_stamp[i]     = acc_stamp;
        cand_next_line[i] = acc_next_line;
      end

      // Expiry after acceptance, so a final completion stops the timer first
      timeout[i] = expiring[i] && !(acc_hit[i] && acc_finish);
      if (timeout[i]) begin
        cand_met[i]       = !cand_valid[i] || cand_met[i];
        cand_valid[i]     = 1'b1;
        cand_last[i]      = 1'b1;
        cand_status[i]    = REL_TIMEOUT;
        cand_next_line[i] = end_line[i];
      end
    end
  end

  // ===========================================================================
  // Release output register
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag.rel_valid  <= 1'b0;
      tag.rel_entry  <= '0;
      tag.rel_write  <= 1'b0;
      tag.rel_status <= REL_OK;
      tag.rel_last   <= 1'b0;
      tag.rel_line   <= '0;
      tag.rel_lines  <= '0;
    end else begin
      tag.rel_valid <= sel_valid;
      if (grant_valid) begin
        tag.rel_entry  <= entry[grant_tag];
        tag.rel_write  <= is_write[grant_tag];
        tag.rel_status <= pend_status[grant_tag];
        tag.rel_last   <= pend_last[grant_tag];
        tag.rel_line   <= rel_from[grant_tag];
        tag.rel_lines  <= RING_SPAN_W'(next_line[grant_tag] - rel_from[grant_tag]);
      end else if (bypass) begin
        tag.rel_entry  <= entry[e_tag];
        tag.rel_write  <= is_write[e_tag];
        tag.rel_status <= acc_merged_status;
        tag.rel_last   <= acc_finish;
        tag.rel_line   <= rel_from[e_tag];
        tag.rel_lines  <= RING_SPAN_W'(acc_next_line - rel_from[e_tag]);
      end
    end
  end

  // ===========================================================================
  // Table update
  // ===========================================================================
  always_comb begin
    live_next       = live;
    inflight_next   = inflight;
    timer_next      = timer_on;
    quarantine_next = quarantine;
    pend_next       = cand_valid;

    for (int i = 0; i < TAGS; i++) begin
      if (alloc_hit[i]) begin
        live_next[i]     = 1'b1;
        inflight_next[i] = 1'b1;
        timer_next[i]    = 1'b0;
        pend_next[i]     = 1'b0;
      end
      if (txnp.valid && (txnp.tag == TAG_W'($unsigned(i))) && live[i]) begin
        timer_next[i] = 1'b1;
      end
      if (acc_hit[i] && acc_finish) begin
        live_next[i]  = 1'b0;
        timer_next[i] = 1'b0;
      end
      // A timed-out value stays out of use until the link goes down, because
      // the device may still answer it at any time before then
      if (!ctl.link_up) begin
        quarantine_next[i] = 1'b0;
      end
      if (timeout[i]) begin
        live_next[i]       = 1'b0;
        timer_next[i]      = 1'b0;
        quarantine_next[i] = 1'b1;
      end
      if (sel_last && (sel_tag == TAG_BITS'($unsigned(i)))) begin
        inflight_next[i] = 1'b0;
      end
    end

    // Flush ends every tag, and the values wait out the RX TLP in progress
    if (ctl.flush) begin
      flush_wait_next = flush_wait | inflight_next;
      live_next       = '0;
      inflight_next   = '0;
      timer_next      = '0;
      pend_next       = '0;
    end else if (!rxc.busy) begin
      flush_wait_next = '0;
    end else begin
      flush_wait_next = flush_wait;
    end
  end

  // Tags in flight, from flops except the final select on a bypassed last release
  logic [COUNT_W-1:0] count_kept;

  assign count_kept = inflight_count + COUNT_W'(alloc_fire) - COUNT_W'(grant_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live           <= '0;
      inflight       <= '0;
      timer_on       <= '0;
      quarantine     <= '0;
      flush_wait     <= '0;
      pend           <= '0;
      pend_met       <= '0;
      pend_last      <= '0;
      inflight_count <= '0;
    end else begin
      live       <= live_next;
      inflight   <= inflight_next;
      timer_on   <= timer_next;
      quarantine <= quarantine_next;
      flush_wait <= flush_wait_next;
      pend       <= pend_next;
      pend_met   <= cand_met;
      pend_last  <= cand_last;
      if (ctl.flush) begin
        inflight_count <= '0;
      end else if (bypass && acc_finish) begin
        inflight_count <= count_kept - 1'b1;
      end else begin
        inflight_count <= count_kept;
      end
    end
  end

  // Request fields
  always_ff @(posedge clk) begin
    for (int i = 0; i < TAGS; i++) begin
      pend_status[i] <= cand_status[i];
      pend_stamp[i]  <= cand_stamp[i];
      next_line[i]   <= cand_next_line[i];

      if (alloc_hit[i]) begin
        is_cfg[i]    <= tag.alloc_cfg;
        is_write[i]  <= tag.alloc_write;
        is_vid[i]    <= tag.alloc_vid;
        entry[i]     <= tag.alloc_entry;
        remain[i]    <= tag.alloc_cfg ? CFG_BYTES : tag.alloc_bytes;
        lower[i]     <= tag.alloc_cfg ? '0 : tag.alloc_lower;
        next_line[i] <= tag.alloc_line;
        end_line[i]  <= alloc_end;
        rel_from[i]  <= tag.alloc_line;
      end else if (bypass_hit[i]) begin
        rel_from[i] <= acc_next_line;
      end else if (grant[i]) begin
        rel_from[i] <= next_line[i];
      end

      if (acc_hit[i]) begin
        remain[i] <= e_remain;
        lower[i]  <= e_lower;
      end

      if (txnp.valid && (txnp.tag == TAG_W'($unsigned(i)))) begin
        deadline[i] <= next_deadline;
      end
    end
  end

  // ===========================================================================
  // Errors and status
  // ===========================================================================
  // Every value timed out: no non-posted request can leave before link down,
  // which the host sees as a host stall, raised once with the last timeout
  logic pool_dry;

  assign pool_dry = (quarantine_next == '1) && (quarantine != '1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.err       <= '0;
      err.hdr_valid <= 1'b0;
    end else begin
      err.err                  <= '0;
      err.err[ERR_UNEXP_CPL]   <= unexpected;
      err.err[ERR_MALFORMED]   <= malformed;
      err.err[ERR_CPL_TIMEOUT] <= (timeout != '0);
      err.err[ERR_HOST_STALL]  <= pool_dry;
      err.hdr_valid            <= unexpected || malformed;
    end
  end

  always_ff @(posedge clk) begin
    if (unexpected || malformed) begin
      err.hdr <= rxc.sop ? rxc.hdr : cur_hdr;
    end
  end

  assign tag.busy = (inflight_count != '0);
  assign idle     = (inflight_count == '0) && !tag.rel_valid;

endmodule
