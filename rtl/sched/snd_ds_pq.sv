// =============================================================================
// snd_ds_pq.sv
// Posted descriptor queue, P data RAM and line prefetch
// =============================================================================

module snd_ds_pq
  import snd_pkg::*;
#(
    parameter  int                 DEPTH      = PQ_DEPTH,
    parameter  int                 DATA_LINES = PQ_DATA_LINES,
    localparam int                 LINE_W     = $clog2(DATA_LINES),
    localparam int                 LPTR_W     = LINE_W + 1,
    localparam int                 BEATS_W    = LINE_W + 1,
    localparam logic [ LPTR_W-1:0] ALL_LINES  = LPTR_W'(DATA_LINES),
    localparam logic [BEATS_W-1:0] ONE_BEAT   = BEATS_W'(1'b1)
) (
    input logic clk,
    input logic rst_n,

    input logic active,
    input logic flush,

    snd_tlp_if.dst p_req,

    // Head descriptor, first line ready in the prefetch buffer
    output logic                 head_valid,
    output logic [TLP_HDR_W-1:0] head_hdr,
    input  logic                 take,

    // Line stream toward the TX output register
    output logic                  line_valid,
    output logic                  line_eop,
    output logic [TLP_KEEP_W-1:0] line_keep,
    output logic [TLP_DATA_W-1:0] line_data,
    input  logic                  line_pop,

    // Events and status
    output logic commit,
    output logic discard,
    output logic waiting,
    output logic empty
);

  localparam int DESC_W = TLP_HDR_W + BEATS_W + TLP_KEEP_W;
  localparam int DCNT_W = $clog2(DEPTH + 1);
  localparam int PCNT_W = 2;
  localparam logic [PCNT_W-1:0] PBUF_DEPTH = 2'd2;

  typedef struct packed {
    logic [TLP_HDR_W-1:0]  hdr;
    logic [BEATS_W-1:0]    beats;
    logic [TLP_KEEP_W-1:0] last_keep;
  } desc_t;

  // ===========================================================================
  // Assembly
  // ===========================================================================
  logic                  asm_busy;
  logic                  asm_drop;
  logic  [TLP_HDR_W-1:0] asm_hdr;
  logic  [  BEATS_W-1:0] asm_beats;
  logic  [   LPTR_W-1:0] wr_line;
  logic  [   LPTR_W-1:0] commit_line;
  logic  [   LPTR_W-1:0] rd_line;
  logic  [   LPTR_W-1:0] lines_used;
  logic  [   LPTR_W-1:0] lines_avail;
  logic  [   DCNT_W-1:0] desc_count;
  logic                  desc_in_ready;
  logic                  space_ok;
  logic                  drop_now;
  logic                  beat;
  logic                  write;
  desc_t                 desc_in;

  assign lines_used        = wr_line - rd_line;
  assign lines_avail       = commit_line - rd_line;
  assign space_ok          = desc_in_ready && (lines_used != ALL_LINES);

  // A TLP that meets a flush or an inactive port is taken and dropped whole
  assign drop_now          = flush || !active || asm_drop;
  assign p_req.ready       = rst_n && (space_ok || drop_now);
  assign beat              = p_req.valid && p_req.ready;
  assign write             = beat && !drop_now;
  assign commit            = write && p_req.eop;

  assign desc_in.hdr       = p_req.sop ? p_req.hdr : asm_hdr;
  assign desc_in.beats     = p_req.sop ? ONE_BEAT : asm_beats + 1'b1;
  assign desc_in.last_keep = p_req.keep;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asm_busy    <= 1'b0;
      asm_drop    <= 1'b0;
      asm_beats   <= '0;
      wr_line     <= '0;
      commit_line <= '0;
    end else begin
      if (beat) begin
        asm_busy <= !p_req.eop;
        asm_drop <= !p_req.eop && drop_now;
      end else if (asm_busy && (flush || !active)) begin
        asm_drop <= 1'b1;
      end

      if (write) begin
        asm_beats <= desc_in.beats;
      end

      // Lines of a dropped TLP are given back at once
      if (drop_now) begin
        wr_line <= commit_line;
      end else if (write) begin
        wr_line <= wr_line + 1'b1;
      end

      if (commit) begin
        commit_line <= wr_line + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write && p_req.sop) begin
      asm_hdr <= p_req.hdr;
    end
  end

  // ===========================================================================
  // Descriptors
  // ===========================================================================
  desc_t                  desc_head;
  logic                   desc_valid;
  logic                   desc_pop;
  logic  [    DCNT_W-1:0] disc_pending;
  logic  [   BEATS_W-1:0] disc_left;
  logic  [   BEATS_W-1:0] cur_left;
  logic  [TLP_KEEP_W-1:0] cur_keep;
  logic                   disc_pop;
  logic                   pbuf_pop;

  snd_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (commit),
      .in_ready (desc_in_ready),
      .in_data  (desc_in),
      .out_valid(desc_valid),
      .out_ready(desc_pop),
      .out_data (desc_head),
      .count    (desc_count)
  );

  // Discarded descriptors leave in order once the TLP on TX has its lines
  assign discard = (disc_pending != '0) && (disc_left == '0) && (cur_left == '0) && desc_valid;
  assign desc_pop = take || discard;
  assign disc_pop = (disc_left != '0) && line_valid;
  assign pbuf_pop = line_pop || disc_pop;

  assign head_valid = desc_valid && (disc_pending == '0) && (disc_left == '0) && (cur_left == '0) &&
                      line_valid;
  assign head_hdr = desc_head.hdr;
  assign waiting = desc_valid && (disc_pending == '0) && (disc_left == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      disc_pending <= '0;
      disc_left    <= '0;
      cur_left     <= '0;
    end else begin
      if (flush) begin
        disc_pending <= desc_count - DCNT_W'(desc_pop);
      end else if (discard) begin
        disc_pending <= disc_pending - 1'b1;
      end

      if (discard) begin
        disc_left <= desc_head.beats;
      end else if (disc_pop) begin
        disc_left <= disc_left - 1'b1;
      end

      if (take) begin
        cur_left <= desc_head.beats - BEATS_W'(line_pop);
      end else if (line_pop) begin
        cur_left <= cur_left - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      cur_keep <= desc_head.last_keep;
    end
  end

  // Framing of the line at the buffer head
  always_comb begin
    if (cur_left == '0) begin
      line_eop  = (desc_head.beats == ONE_BEAT);
      line_keep = line_eop ? desc_head.last_keep : '1;
    end else begin
      line_eop  = (cur_left == ONE_BEAT);
      line_keep = line_eop ? cur_keep : '1;
    end
  end

  // ===========================================================================
  // Data RAM and prefetch
  // ===========================================================================
  logic                  rd_issue;
  logic                  rd_pending;
  logic [TLP_DATA_W-1:0] rd_data;
  logic [TLP_DATA_W-1:0] pbuf_data  [PBUF_DEPTH];
  logic                  pbuf_wr;
  logic                  pbuf_rd;
  logic [    PCNT_W-1:0] pbuf_count;
  logic [    PCNT_W-1:0] pbuf_fill;

  snd_ram_2p #(
      .DEPTH(DATA_LINES),
      .WIDTH(TLP_DATA_W)
  ) u_data_ram (
      .clk    (clk),
      .wr_en  (write),
      .wr_addr(wr_line[LINE_W-1:0]),
      .wr_mask('1),
      .wr_data(p_req.data),
      .rd_en  (rd_issue),
      .rd_addr(rd_line[LINE_W-1:0]),
      .rd_data(rd_data)
  );

  // Only committed lines are read, so a line is never read in its write
  // cycle. A read is issued only when the two-line buffer has room for it.
  assign pbuf_fill = pbuf_count + PCNT_W'(rd_pending) - PCNT_W'(pbuf_pop);
  assign rd_issue  = (lines_avail != '0) && (pbuf_fill < PBUF_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_line    <= '0;
      rd_pending <= 1'b0;
      pbuf_wr    <= 1'b0;
      pbuf_rd    <= 1'b0;
      pbuf_count <= '0;
    end else begin
      rd_pending <= rd_issue;
      if (rd_issue) begin
        rd_line <= rd_line + 1'b1;
      end
      if (rd_pending) begin
        pbuf_wr <= !pbuf_wr;
      end
      if (pbuf_pop) begin
        pbuf_rd <= !pbuf_rd;
      end
      pbuf_count <= pbuf_fill;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_pending) begin
      pbuf_data[pbuf_wr] <= rd_data;
    end
  end

  assign line_valid = (pbuf_count != '0);
  assign line_data = pbuf_data[pbuf_rd];

  assign empty = (desc_count == '0) && !asm_busy && (cur_left == '0) && (disc_left == '0) &&
                 (pbuf_count == '0) && !rd_pending && (wr_line == rd_line);

endmodule
