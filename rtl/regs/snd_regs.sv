// =============================================================================
// snd_regs.sv
// APB4 register file and 1 us timebase
// =============================================================================

module snd_regs
  import snd_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,

  // APB4
  input  logic                       apb_psel,
  input  logic                       apb_penable,
  input  logic                       apb_pwrite,
  input  logic [APB_ADDR_W-1:0]      apb_paddr,
  input  logic [APB_DATA_W-1:0]      apb_pwdata,
  input  logic [APB_DATA_W/8-1:0]    apb_pstrb,
  input  logic [2:0]                 apb_pprot,
  output logic [APB_DATA_W-1:0]      apb_prdata,
  output logic                       apb_pready,
  output logic                       apb_pslverr,

  snd_cfg_if.regs                    cfg,
  snd_csr_if.regs                    csr,

  // Status inputs
  input  logic [NUM_PORTS-1:0]       idle,
  input  logic [NUM_PORTS-1:0][3:0]  intx
);

endmodule
