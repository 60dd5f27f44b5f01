// =============================================================================
// snd_host_fifo.sv
// Small flop FIFO for host bridge command queues
// =============================================================================

module snd_host_fifo #(
    parameter  int WIDTH = 8,
    parameter  int DEPTH = 4,
    localparam int PTR_W = $clog2(DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic [WIDTH-1:0] mem   [DEPTH];
  logic [PTR_W-1:0] wr_q;
  logic [PTR_W-1:0] rd_q;
  logic [PTR_W-1:0] count;

  // Depth is a power of two, the pointers carry one wrap bit
  assign count     = wr_q - rd_q;
  assign in_ready  = (count != PTR_W'($unsigned(DEPTH)));
  assign out_valid = (count != '0);
  assign out_data  = mem[rd_q[PTR_W-2:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_q <= '0;
      rd_q <= '0;
    end else begin
      if (in_valid && in_ready) begin
        wr_q <= wr_q + 1'b1;
      end
      if (out_valid && out_ready) begin
        rd_q <= rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      mem[wr_q[PTR_W-2:0]] <= in_data;
    end
  end

  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("snd_host_fifo: depth %0d is not a power of two", DEPTH);
  end

endmodule
