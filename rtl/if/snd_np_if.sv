// =============================================================================
// snd_np_if.sv
// Device non-posted requests into the read ring
// =============================================================================

interface snd_np_if;
  import snd_pkg::*;

  logic                 valid;
  logic [TLP_HDR_W-1:0] hdr;
  logic [    SEQ_W-1:0] stamp;
  logic                 unsup;

  // NPH credit return, one request per pulse
  logic                 free;

  modport src(output valid, output hdr, output stamp, output unsup, input free);
  modport dst(input valid, input hdr, input stamp, input unsup, output free);
endinterface
