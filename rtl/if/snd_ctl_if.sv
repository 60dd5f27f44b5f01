// =============================================================================
// snd_ctl_if.sv
// Containment state of one port
// =============================================================================

interface snd_ctl_if;
  import snd_pkg::*;

  port_state_e state;
  logic        link_up;
  logic        active;
  logic        gate;
  logic        flush;
  logic        drained;

  modport cont(output state, output link_up, output active, output gate, output flush, input drained);
  modport unit(input state, input link_up, input active, input gate, input flush);
  modport dma(input state, input link_up, input active, input gate, input flush, output drained);
endinterface
