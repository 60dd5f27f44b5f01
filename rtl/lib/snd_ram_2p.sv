// =============================================================================
// snd_ram_2p.sv
// Two-port RAM wrapper, one write and one read port
// =============================================================================

module snd_ram_2p #(
  parameter int DEPTH = 64,
  parameter int WIDTH = 128,
  localparam int ADDR_W = $clog2(DEPTH),
  localparam int COLS   = WIDTH / 32
) (
  input  logic              clk,

  input  logic              wr_en,
  input  logic [ADDR_W-1:0] wr_addr,
  input  logic [COLS-1:0]   wr_mask,
  input  logic [WIDTH-1:0]  wr_data,

  input  logic              rd_en,
  input  logic [ADDR_W-1:0] rd_addr,
  output logic [WIDTH-1:0]  rd_data
);

`ifdef SND_SRAM_MACROS
  localparam int BITS = DEPTH * WIDTH;

  if (BITS > 4096) begin : g_macro
    // Macro columns, one DW each, so the DW mask becomes the column write enable
    for (genvar col = 0; col < COLS; col++) begin : g_col
      logic col_wr;
      assign col_wr = wr_en && wr_mask[col];

      if (DEPTH == 64) begin : g_d64
        RM_IHPSG13_2P_64x32_c2 u_sram (
          .A_CLK  (clk),
          .A_MEN  (col_wr),
          .A_WEN  (col_wr),
          .A_REN  (1'b0),
          .A_ADDR (wr_addr),
          .A_DIN  (wr_data[col*32+:32]),
          .A_DLY  (1'b1),
          .A_DOUT (),
          .B_CLK  (clk),
          .B_MEN  (rd_en),
          .B_WEN  (1'b0),
          .B_REN  (rd_en),
          .B_ADDR (rd_addr),
          .B_DIN  (32'd0),
          .B_DLY  (1'b1),
          .B_DOUT (rd_data[col*32+:32])
        );
      end else if (DEPTH == 256) begin : g_d256
        RM_IHPSG13_2P_256x32_c2_bm_bist u_sram (
          .A_CLK       (clk),
          .A_MEN       (col_wr),
          .A_WEN       (col_wr),
          .A_REN       (1'b0),
          .A_ADDR      (wr_addr),
          .A_DIN       (wr_data[col*32+:32]),
          .A_DLY       (1'b1),
          .A_DOUT      (),
          .A_BM        ({32{1'b1}}),
          .A_BIST_CLK  (1'b0),
          .A_BIST_EN   (1'b0),
          .A_BIST_MEN  (1'b0),
          .A_BIST_WEN  (1'b0),
          .A_BIST_REN  (1'b0),
          .A_BIST_ADDR ('0),
          .A_BIST_DIN  ('0),
          .A_BIST_BM   ('0),
          .B_CLK       (clk),
          .B_MEN       (rd_en),
          .B_WEN       (1'b0),
          .B_REN       (rd_en),
          .B_ADDR      (rd_addr),
          .B_DIN       (32'd0),
          .B_DLY       (1'b1),
          .B_DOUT      (rd_data[col*32+:32]),
          .B_BM        ({32{1'b0}}),
          .B_BIST_CLK  (1'b0),
          .B_BIST_EN   (1'b0),
          .B_BIST_MEN  (1'b0),
          .B_BIST_WEN  (1'b0),
          .B_BIST_REN  (1'b0),
          .B_BIST_ADDR ('0),
          .B_BIST_DIN  ('0),
          .B_BIST_BM   ('0)
        );
      end else if (DEPTH == 512) begin : g_d512
        RM_IHPSG13_2P_512x32_c2_bm_bist u_sram (
          .A_CLK       (clk),
          .A_MEN       (col_wr),
          .A_WEN       (col_wr),
          .A_REN       (1'b0),
          .A_ADDR      (wr_addr),
          .A_DIN       (wr_data[col*32+:32]),
          .A_DLY       (1'b1),
          .A_DOUT      (),
          .A_BM        ({32{1'b1}}),
          .A_BIST_CLK  (1'b0),
          .A_BIST_EN   (1'b0),
          .A_BIST_MEN  (1'b0),
          .A_BIST_WEN  (1'b0),
          .A_BIST_REN  (1'b0),
          .A_BIST_ADDR ('0),
          .A_BIST_DIN  ('0),
          .A_BIST_BM   ('0),
          .B_CLK       (clk),
          .B_MEN       (rd_en),
          .B_WEN       (1'b0),
          .B_REN       (rd_en),
          .B_ADDR      (rd_addr),
          .B_DIN       (32'd0),
          .B_DLY       (1'b1),
          .B_DOUT      (rd_data[col*32+:32]),
          .B_BM        ({32{1'b0}}),
          .B_BIST_CLK  (1'b0),
          .B_BIST_EN   (1'b0),
          .B_BIST_MEN  (1'b0),
          .B_BIST_WEN  (1'b0),
          .B_BIST_REN  (1'b0),
          .B_BIST_ADDR ('0),
          .B_BIST_DIN  ('0),
          .B_BIST_BM   ('0)
        );
      end else begin : g_unsupported
        $error("snd_ram_2p: no SRAM macro of depth %0d", DEPTH);
      end
    end
  end else begin : g_flops
`endif

    // Behavioral array, read data held while rd_en is low
    logic [WIDTH-1:0] mem [DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        for (int col = 0; col < COLS; col++) begin
          if (wr_mask[col]) begin
            mem[wr_addr][col*32+:32] <= wr_data[col*32+:32];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
`ifndef SND_SRAM_MACROS
        // The macros leave a same-address read undefined, so the model does too
        if (wr_en && (wr_addr == rd_addr)) begin
          for (int col = 0; col < COLS; col++) begin
            if (wr_mask[col]) begin
              rd_data[col*32+:32] <= 'x;
            end
          end
        end
`endif
      end
    end

`ifdef SND_SRAM_MACROS
  end
`endif

  // Width must tile into DW columns
  if ((WIDTH % 32) != 0) begin : g_bad_width
    $error("snd_ram_2p: width %0d is not a multiple of 32", WIDTH);
  end

endmodule
