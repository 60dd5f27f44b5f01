// =============================================================================
// snd_err_if.sv
// Error events of one unit for one port
// =============================================================================

interface snd_err_if;
  import snd_pkg::*;

  err_vec_t                 err;
  logic                     hdr_valid;
  logic     [TLP_HDR_W-1:0] hdr;

  modport src(output err, output hdr_valid, output hdr);
  modport dst(input err, input hdr_valid, input hdr);
endinterface
