// =============================================================================
// snd_dma_cplout.sv
// Completion queue and output register of one port
// =============================================================================

module snd_dma_cplout
  import snd_pkg::*;
  import snd_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic drop,

    // From the beat engine
    input  logic                   hdr_push,
    input  logic   [TLP_HDR_W-1:0] hdr_in,
    input  logic                   beat_push,
    input  cbeat_t                 beat_in,
    output logic                   hdr_pop,
    output logic                   beat_pop,

    // Completion stream toward the scheduler
    output logic                  cpl_valid,
    input  logic                  cpl_ready,
    output logic                  cpl_sop,
    output logic                  cpl_eop,
    output logic [ TLP_HDR_W-1:0] cpl_hdr,
    output logic [TLP_DATA_W-1:0] cpl_data,
    output logic [TLP_KEEP_W-1:0] cpl_keep,

    // Last completion of a request accepted
    output logic np_free,

    output logic idle
);

  logic                        beat_valid;
  logic                        beat_in_ready;
  logic   [CPL_BEAT_CNT_W-1:0] beat_count;
  logic                        hdr_in_ready;
  logic                        hdr_valid;
  logic   [ CPL_HDR_CNT_W-1:0] hdr_count;
  cbeat_t                      beat;
  logic   [     TLP_HDR_W-1:0] hdr;
  logic                        open;
  logic                        dropping;
  logic                        skip;
  logic                        load;
  logic                        cpl_last;

  snd_fifo #(
      .WIDTH($bits(cbeat_t)),
      .DEPTH(CPL_BEATS)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (beat_push),
      .in_ready (beat_in_ready),
      .in_data  (beat_in),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat),
      .count    (beat_count)
  );

  snd_fifo #(
      .WIDTH(TLP_HDR_W),
      .DEPTH(CPL_HDRS)
  ) u_hdr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (hdr_push),
      .in_ready (hdr_in_ready),
      .in_data  (hdr_in),
      .out_valid(hdr_valid),
      .out_ready(hdr_pop),
      .out_data (hdr),
      .count    (hdr_count)
  );

  // ===========================================================================
  // Output register
  // ===========================================================================
  // A completion whose sop has not been presented is dropped whole while the
  // port is gated. One already started runs to eop without a gap.
  assign open     = !cpl_valid || cpl_ready;
  assign skip     = beat_valid && (dropping || (beat.sop && drop));
  assign load     = beat_valid && open && !skip;
  assign beat_pop = skip || load;
  assign hdr_pop  = beat_pop && beat.sop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropping  <= 1'b0;
      cpl_valid <= 1'b0;
      cpl_sop   <= 1'b0;
      cpl_eop   <= 1'b0;
      cpl_hdr   <= '0;
      cpl_data  <= '0;
      cpl_keep  <= '0;
      cpl_last  <= 1'b0;
    end else begin
      if (skip) begin
        dropping <= !beat.eop;
      end
      if (load) begin
        cpl_valid <= 1'b1;
        cpl_sop   <= beat.sop;
        cpl_eop   <= beat.eop;
        cpl_data  <= beat.data;
        cpl_keep  <= beat.keep;
        cpl_last  <= beat.last;
        if (beat.sop) begin
          cpl_hdr <= hdr;
        end
      end else if (cpl_ready) begin
        cpl_valid <= 1'b0;
      end
    end
  end

  assign np_free = cpl_valid && cpl_ready && cpl_eop && cpl_last;
  assign idle    = !beat_valid && !cpl_valid && !dropping;

endmodule
