// =============================================================================
// snd_cfg_if.sv
// Register file modes and the 1 us tick
// =============================================================================

interface snd_cfg_if;
  import snd_pkg::*;

  port_cfg_t [NUM_PORTS-1:0] port;
  glb_cfg_t                  glb;
  logic                      tick;

  modport regs(output port, output glb, output tick);
  modport unit(input port, input glb, input tick);
endinterface
