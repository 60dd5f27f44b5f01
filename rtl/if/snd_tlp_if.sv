// =============================================================================
// snd_tlp_if.sv
// TLP stream with header sideband and DW keep
// =============================================================================

interface snd_tlp_if;
  import snd_pkg::*;

  logic                  valid;
  logic                  ready;
  logic                  sop;
  logic                  eop;
  logic [ TLP_HDR_W-1:0] hdr;
  logic [TLP_DATA_W-1:0] data;
  logic [TLP_KEEP_W-1:0] keep;

  modport src(output valid, output sop, output eop, output hdr, output data, output keep, input ready);
  modport dst(input valid, input sop, input eop, input hdr, input data, input keep, output ready);
  modport mon(input valid, input sop, input eop, input hdr, input data, input keep, input ready);
endinterface
