// =============================================================================
// snd_rx_post_buf.sv
// Posted RX data banks and released TLP queue
// =============================================================================

module snd_rx_post_buf
  import snd_pkg::*;
  import snd_rx_pkg::*;
#(
    parameter  int HDRS   = PRX_HDRS,
    parameter  int HALVES = PRX_HALVES,
    localparam int HALF_W = $clog2(HALVES),
    localparam int PH_W   = $clog2(HDRS) + 1,
    localparam int PD_W   = HALF_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Payload write, one half-line per beat
    input logic                  wr_en,
    input logic [    HALF_W-1:0] wr_half,
    input logic [TLP_KEEP_W-1:0] wr_mask,
    input logic [TLP_DATA_W-1:0] wr_data,

    // Release of a checked TLP
    input  logic                 push,
    input  logic [TLP_HDR_W-1:0] push_hdr,
    input  logic [     PD_W-1:0] push_halves,
    output logic [   HALF_W-1:0] next_base,

    // Occupancy and the credits of a freed TLP
    output logic [PH_W-1:0] ph_used,
    output logic [PD_W-1:0] pd_used,
    output logic            free,
    output logic [PD_W-1:0] free_halves,

    snd_post_if.src post
);

  localparam int SLOT_W = $clog2(HDRS);
  localparam int PTR_W = SLOT_W + 1;
  localparam int BANK_W = HALF_W - 1;
  localparam int BANK_DEPTH = HALVES / 2;

  logic [ TLP_HDR_W-1:0] desc_hdr     [HDRS];
  logic [    HALF_W-1:0] desc_base    [HDRS];
  logic [      PD_W-1:0] desc_halves  [HDRS];

  logic [     PTR_W-1:0] push_ptr;
  logic [     PTR_W-1:0] show_ptr;
  logic [     PTR_W-1:0] free_ptr;
  logic                  pop;

  logic                  even_wr;
  logic                  odd_wr;
  logic [    BANK_W-1:0] even_rd_addr;
  logic [    BANK_W-1:0] odd_rd_addr;
  logic                  even_rd_en;
  logic                  odd_rd_en;
  logic [TLP_DATA_W-1:0] even_rd_data;
  logic [TLP_DATA_W-1:0] odd_rd_data;
  logic                  rd_odd_q;
  logic                  rd_valid_q;
  logic [MEM_DATA_W-1:0] rd_data_q;

  // ===========================================================================
  // Released TLP queue
  // ===========================================================================
  assign post.valid  = (show_ptr != push_ptr);
  assign post.hdr    = desc_hdr[show_ptr[SLOT_W-1:0]];
  assign post.base   = desc_base[show_ptr[SLOT_W-1:0]];
  assign pop         = post.valid && post.ready;

  assign free        = post.free;
  assign free_halves = desc_halves[free_ptr[SLOT_W-1:0]];
  assign ph_used     = push_ptr - free_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_ptr  <= '0;
      show_ptr  <= '0;
      free_ptr  <= '0;
      next_base <= '0;
      pd_used   <= '0;
    end else begin
      if (push) begin
        push_ptr  <= push_ptr + 1'b1;
        next_base <= next_base + HALF_W'(push_halves);
      end
      if (pop) begin
        show_ptr <= show_ptr + 1'b1;
      end
      if (free) begin
        free_ptr <= free_ptr + 1'b1;
      end
      pd_used <= pd_used + (push ? push_halves : '0) - (free ? free_halves : '0);
    end
  end

  // Descriptor storage, not reset
  always_ff @(posedge clk) begin
    if (push) begin
      desc_hdr[push_ptr[SLOT_W-1:0]]    <= push_hdr;
      desc_base[push_ptr[SLOT_W-1:0]]   <= next_base;
      desc_halves[push_ptr[SLOT_W-1:0]] <= push_halves;
    end
  end

  // ===========================================================================
  // Data banks by half-line parity
  // ===========================================================================
  // A read of half h takes h and h+1, so the even bank reads one row further
  // when h is odd and both halves come out in the same cycle.
  assign even_wr      = wr_en && !wr_half[0];
  assign odd_wr       = wr_en && wr_half[0];
  assign even_rd_addr = post.rd_half[HALF_W-1:1] + BANK_W'(post.rd_half[0]);
  assign odd_rd_addr  = post.rd_half[HALF_W-1:1];

  // A read always takes two halves, so the upper one can lie past the end of
  // the TLP and be the half that RX writes in the same cycle. Its data is
  // never used, and that bank's read is skipped because the SRAM leaves a
  // read of the row being written undefined.
  assign even_rd_en   = post.rd_en && !(even_wr && (wr_half[HALF_W-1:1] == even_rd_addr));
  assign odd_rd_en    = post.rd_en && !(odd_wr && (wr_half[HALF_W-1:1] == odd_rd_addr));

  snd_ram_2p #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(TLP_DATA_W)
  ) u_even_bank (
      .clk    (clk),
      .wr_en  (even_wr),
      .wr_addr(wr_half[HALF_W-1:1]),
      .wr_mask(wr_mask),
      .wr_data(wr_data),
      .rd_en  (even_rd_en),
      .rd_addr(even_rd_addr),
      .rd_data(even_rd_data)
  );

  snd_ram_2p #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(TLP_DATA_W)
  ) u_odd_bank (
      .clk    (clk),
      .wr_en  (odd_wr),
      .wr_addr(wr_half[HALF_W-1:1]),
      .wr_mask(wr_mask),
      .wr_data(wr_data),
      .rd_en  (odd_rd_en),
      .rd_addr(odd_rd_addr),
      .rd_data(odd_rd_data)
  );

  // ===========================================================================
  // Read data register
  // ===========================================================================
  // The banks' read access takes most of the cycle, so the read data is
  // registered here and the reader sees it two cycles after its request.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_odd_q   <= 1'b0;
    end else begin
      rd_valid_q <= post.rd_en;
      if (post.rd_en) begin
        rd_odd_q <= post.rd_half[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_q) begin
      rd_data_q <= rd_odd_q ? {even_rd_data, odd_rd_data} : {odd_rd_data, even_rd_data};
    end
  end

  assign post.rd_data = rd_data_q;

endmodule
