// =============================================================================
// snd_cpl_free_list.sv
// Tag value free list in return order
// =============================================================================

module snd_cpl_free_list
  import snd_pkg::*;
#(
    parameter int VALUES = NUM_TAG_VALUES
) (
    input logic clk,
    input logic rst_n,

    // Allocation from the head
    input  logic                      pop,
    output logic                      not_empty,
    output logic [$clog2(VALUES)-1:0] head,

    // Values off the list, and those not yet allowed back
    input  logic [          VALUES-1:0] hold,
    output logic [          VALUES-1:0] held,
    output logic [$clog2(VALUES+1)-1:0] count
);

  localparam int VALUE_W = $clog2(VALUES);
  localparam int COUNT_W = $clog2(VALUES + 1);

  logic [VALUE_W-1:0] slot         [VALUES];
  logic [VALUE_W-1:0] rd_ptr;
  logic [VALUE_W-1:0] wr_ptr;
  logic [ VALUES-1:0] returning;
  logic [ VALUES-1:0] return_grant;
  logic               push;
  logic [VALUE_W-1:0] push_tag;

  assign not_empty = (count != '0);
  assign head      = slot[rd_ptr];

  // Return selection, one value per cycle
  // Round robin, so that a value released while the batch of a link down or
  // flush returns waits behind that batch instead of overtaking it.
  assign returning = held & ~hold;
  assign push      = (returning != '0);

  snd_rr_arb #(
      .N(VALUES)
  ) u_return_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (returning),
      .advance(1'b1),
      .grant  (return_grant)
  );

  always_comb begin
    push_tag = '0;
    for (int i = 0; i < VALUES; i++) begin
      if (return_grant[i]) begin
        push_tag = push_tag | VALUE_W'($unsigned(i));
      end
    end
  end

  // List storage, reset to every value in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < VALUES; i++) begin
        slot[i] <= VALUE_W'($unsigned(i));
      end
    end else if (push) begin
      slot[wr_ptr] <= push_tag;
    end
  end

  // Pointers wrap naturally because the list holds every value
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= COUNT_W'(VALUES);
      held   <= '0;
    end else begin
      if (pop) begin
        rd_ptr     <= rd_ptr + 1'b1;
        held[head] <= 1'b1;
      end
      if (push) begin
        wr_ptr         <= wr_ptr + 1'b1;
        held[push_tag] <= 1'b0;
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  if (VALUES != (1 << VALUE_W)) begin : g_bad_size
    $error("snd_cpl_free_list: tag values must fill their width");
  end

endmodule
