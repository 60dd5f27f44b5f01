// =============================================================================
// snd_ds_stall.sv
// Transmit stall timer of one waiting TLP
// =============================================================================

module snd_ds_stall
  import snd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             tick,
    input logic [CTO_W-1:0] limit,

    // Wait of the TLP timed here
    input logic waiting,
    input logic sent,
    input logic restart,

    // Wait carried over from the timer the TLP leaves
    input logic             load,
    input logic [CTO_W-1:0] load_ticks,
    input logic             load_fired,

    output logic             stall,
    output logic [CTO_W-1:0] next_ticks,
    output logic             next_fired
);

  logic [CTO_W-1:0] ticks;
  logic             fired;
  logic             count;
  logic             due;

  // Fires on the first tick with the count at or past the limit, so never
  // before the limit has passed, and at once after a lowered limit. The count
  // stops below the limit, so it never wraps.
  assign count      = waiting && tick && !fired;
  assign due        = (ticks >= limit);
  assign stall      = count && due && !sent;
  assign next_ticks = (count && !due) ? ticks + 1'b1 : ticks;
  assign next_fired = fired || (count && due);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ticks <= '0;
      fired <= 1'b0;
    end else if (load) begin
      ticks <= load_ticks;
      fired <= load_fired;
    end else if (!waiting || sent || restart) begin
      ticks <= '0;
      fired <= 1'b0;
    end else begin
      ticks <= next_ticks;
      fired <= next_fired;
    end
  end

endmodule
