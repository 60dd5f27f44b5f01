// =============================================================================
// snd_fence_if.sv
// Retired posted count of one port
// =============================================================================

interface snd_fence_if;
  import snd_pkg::*;

  logic [SEQ_W-1:0] retired;

  modport src(output retired);
  modport dst(input retired);
endinterface
