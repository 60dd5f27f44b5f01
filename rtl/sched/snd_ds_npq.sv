// =============================================================================
// snd_ds_npq.sv
// Non-posted request queue with posted-order stamps
// =============================================================================

module snd_ds_npq
  import snd_pkg::*;
#(
    parameter  int               DEPTH      = NPQ_DEPTH,
    localparam int               PTR_W      = $clog2(DEPTH),
    localparam int               CNT_W      = $clog2(DEPTH + 1),
    localparam logic [CNT_W-1:0] FULL_COUNT = CNT_W'(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Entry
    input  logic                  push,
    input  logic [ TLP_HDR_W-1:0] push_hdr,
    input  logic [          31:0] push_data,
    input  logic [TLP_KEEP_W-1:0] push_keep,
    input  logic [     SEQ_W-1:0] push_stamp,
    output logic                  full,

    // Posted TLPs granted so far
    input logic [SEQ_W-1:0] p_granted,

    // Head
    output logic                  head_valid,
    output logic                  head_eligible,
    output logic [ TLP_HDR_W-1:0] head_hdr,
    output logic [          31:0] head_data,
    output logic [TLP_KEEP_W-1:0] head_keep,
    input  logic                  pop,

    output logic [CNT_W-1:0] count
);

  logic [ TLP_HDR_W-1:0] hdr_mem  [DEPTH];
  logic [          31:0] data_mem [DEPTH];
  logic [TLP_KEEP_W-1:0] keep_mem [DEPTH];
  logic [     SEQ_W-1:0] stamp_mem[DEPTH];
  logic [     DEPTH-1:0] met;
  logic [     PTR_W-1:0] wr_ptr;
  logic [     PTR_W-1:0] rd_ptr;

  assign full          = (count == FULL_COUNT);
  assign head_valid    = (count != '0);
  assign head_hdr      = hdr_mem[rd_ptr];
  assign head_data     = data_mem[rd_ptr];
  assign head_keep     = keep_mem[rd_ptr];
  assign head_eligible = met[rd_ptr] || seq_reached(p_granted, stamp_mem[rd_ptr]);

  // Pointers
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      count <= count + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // Sticky fence bits, so a long wait can never wrap the stamp compare
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      met <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (push && (wr_ptr == i[PTR_W-1:0])) begin
          met[i] <= seq_reached(p_granted, push_stamp);
        end else if (seq_reached(p_granted, stamp_mem[i])) begin
          met[i] <= 1'b1;
        end
      end
    end
  end

  // Storage, not reset
  always_ff @(posedge clk) begin
    if (push) begin
      hdr_mem[wr_ptr]   <= push_hdr;
      data_mem[wr_ptr]  <= push_data;
      keep_mem[wr_ptr]  <= push_keep;
      stamp_mem[wr_ptr] <= push_stamp;
    end
  end

endmodule
