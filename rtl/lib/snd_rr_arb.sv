// =============================================================================
// snd_rr_arb.sv
// Round-robin arbiter with one-hot grant
// =============================================================================

module snd_rr_arb #(
    parameter int N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         advance,
    output logic [N-1:0] grant
);

  logic [  N-1:0] last;
  logic [2*N-1:0] doubled;
  logic [2*N-1:0] masked;
  logic [  N-1:0] above;

  // Requests above the last winner first, then wrap
  always_comb begin
    above = '0;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < i; j++) begin
        if (last[j]) begin
          above[i] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    doubled = {req, req & above};
    masked  = doubled & ~(doubled - 1'b1);
    grant   = masked[N-1:0] | masked[2*N-1:N];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last <= {1'b1, {(N - 1) {1'b0}}};
    end else if (advance && (req != '0)) begin
      last <= grant;
    end
  end

endmodule
