// =============================================================================
// snd_dma_rd.sv
// Memory read channels and staging RAM
// =============================================================================

module snd_dma_rd
  import snd_pkg::*;
  import snd_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0] gate,

    // Read requests per port
    input  logic [NUM_PORTS-1:0]                 ar_req,
    input  logic [NUM_PORTS-1:0][MEM_ADDR_W-1:0] ar_addr,
    input  logic [NUM_PORTS-1:0][  AR_LEN_W-1:0] ar_len,
    input  logic [NUM_PORTS-1:0][    SLOT_W-1:0] ar_slot,
    output logic [NUM_PORTS-1:0]                 ar_grant,

    // Read data toward the slot owners
    output logic [NUM_PORTS-1:0]                  r_valid,
    output logic [   SLOT_W-1:0]                  r_slot,
    output logic                                  r_last,
    output logic                                  r_error,
    input  logic [NUM_PORTS-1:0][SLOT_LINE_W-1:0] r_line,

    // Staging read port
    input  logic                    stage_rd_en,
    input  logic [STAGE_LINE_W-1:0] stage_rd_line,
    output logic [  MEM_DATA_W-1:0] stage_rd_data,

    // Memory read address
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  MEM_ID_W-1:0] m_axi_arid,
    output logic [MEM_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,

    // Memory read data
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  MEM_ID_W-1:0] m_axi_rid,
    input  logic [MEM_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast
);

  localparam logic [2:0] SIZE_32B = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic [ NUM_PORTS-1:0] req;
  logic [ NUM_PORTS-1:0] grant;
  logic                  ar_load;
  logic [    PORT_W-1:0] ar_port;

  logic                  beat_valid;
  logic [  MEM_ID_W-1:0] beat_id;
  logic [MEM_DATA_W-1:0] beat_data;
  logic                  beat_error;
  logic                  beat_last;
  logic [    PORT_W-1:0] beat_port;

  logic                  stage_rd_q;
  logic [MEM_DATA_W-1:0] stage_ram_data;

  // ===========================================================================
  // AR arbitration and register
  // ===========================================================================
  assign req     = ar_req & ~gate;
  assign ar_load = (!m_axi_arvalid || m_axi_arready) && (req != '0);

  snd_rr_arb #(
      .N(NUM_PORTS)
  ) u_ar_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(ar_load),
      .grant  (grant)
  );

  assign ar_port  = grant[1] ? 1'b1 : 1'b0;
  assign ar_grant = ar_load ? grant : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      m_axi_arid    <= '0;
      m_axi_araddr  <= '0;
      m_axi_arlen   <= '0;
    end else if (ar_load) begin
      m_axi_arvalid <= 1'b1;
      m_axi_arid    <= {ar_port, ar_slot[ar_port]};
      m_axi_araddr  <= ar_addr[ar_port];
      m_axi_arlen   <= AXI_LEN_W'(ar_len[ar_port]);
    end else if (m_axi_arready) begin
      m_axi_arvalid <= 1'b0;
    end
  end

  assign m_axi_arsize  = SIZE_32B;
  assign m_axi_arburst = BURST_INCR;

  // ===========================================================================
  // Read data register
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_rready <= 1'b0;
      beat_valid   <= 1'b0;
      beat_id      <= '0;
      beat_error   <= 1'b0;
      beat_last    <= 1'b0;
    end else begin
      m_axi_rready <= 1'b1;
      beat_valid   <= m_axi_rvalid && m_axi_rready;
      if (m_axi_rvalid && m_axi_rready) begin
        beat_id    <= m_axi_rid;
        beat_error <= (m_axi_rresp != 2'b00);
        beat_last  <= m_axi_rlast;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && m_axi_rready) begin
      beat_data <= m_axi_rdata;
    end
  end

  assign beat_port = beat_id[MEM_ID_W-1];
  assign r_slot    = beat_id[SLOT_W-1:0];
  assign r_last    = beat_last;
  assign r_error   = beat_error;

  always_comb begin
    r_valid            = '0;
    r_valid[beat_port] = beat_valid;
  end

  // ===========================================================================
  // Staging RAM
  // ===========================================================================
  // Data of a gated port is taken and dropped, while its slot still counts
  // the beats so that the slot ends busy until RLAST.
  snd_ram_2p #(
      .DEPTH(STAGE_LINES),
      .WIDTH(MEM_DATA_W)
  ) u_staging (
      .clk    (clk),
      .wr_en  (beat_valid && !gate[beat_port]),
      .wr_addr({beat_id, r_line[beat_port]}),
      .wr_mask('1),
      .wr_data(beat_data),
      .rd_en  (stage_rd_en),
      .rd_addr(stage_rd_line),
      .rd_data(stage_ram_data)
  );

  // The macros' read access takes most of the cycle, so the staging read
  // data is registered here and the reader sees it two cycles after its
  // request.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_rd_q <= 1'b0;
    end else begin
      stage_rd_q <= stage_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_rd_q) begin
      stage_rd_data <= stage_ram_data;
    end
  end

endmodule
