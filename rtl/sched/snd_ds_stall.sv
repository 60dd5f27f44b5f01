// =============================================================================
// snd_ds_stall.sv
// Transmit stall timer of one queue head
// =============================================================================

module snd_ds_stall
  import snd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             tick,
    input logic [CTO_W-1:0] limit,
    input logic             waiting,
    input logic             granted,

    output logic stall
);

  logic [CTO_W-1:0] ticks;
  logic             fired;

  // Fires on the tick after the limit, so never before the limit has passed
  assign stall = waiting && !granted && tick && !fired && (ticks == limit);

  always_ff @(posedge clk) begin
    if (!rst_n || !waiting || granted) begin
      ticks <= '0;
      fired <= 1'b0;
    end else if (tick && !fired) begin
      if (ticks == limit) begin
        fired <= 1'b1;
      end else begin
        ticks <= ticks + 1'b1;
      end
    end
  end

endmodule
