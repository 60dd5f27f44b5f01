// =============================================================================
// snd_ctl_if.sv
// Containment state of one port
// =============================================================================

interface snd_ctl_if;
  import snd_pkg::*;

  logic link_up;
  logic active;
  logic gate;
  logic contained;
  logic flush;
  logic drained;

  modport cont(output link_up, output active, output gate, output contained, output flush, input drained);
  modport unit(input link_up, input active, input gate, input flush);
  modport dma(input link_up, input active, input gate, input contained, input flush, output drained);
endinterface
