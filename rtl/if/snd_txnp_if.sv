// =============================================================================
// snd_txnp_if.sv
// Non-posted request first beat accepted on TX
// =============================================================================

interface snd_txnp_if;
  import snd_pkg::*;

  logic             valid;
  logic [TAG_W-1:0] tag;

  modport src(output valid, output tag);
  modport dst(input valid, input tag);
endinterface
