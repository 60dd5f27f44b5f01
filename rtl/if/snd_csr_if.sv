// =============================================================================
// snd_csr_if.sv
// Status, error log and link control between registers and containment
// =============================================================================

interface snd_csr_if;
  import snd_pkg::*;

  // Containment to registers
  port_state_e [NUM_PORTS-1:0]                state;
  logic        [NUM_PORTS-1:0]                link_up;
  err_vec_t    [NUM_PORTS-1:0]                err_status;
  logic        [NUM_PORTS-1:0]                log_valid;
  err_code_e   [NUM_PORTS-1:0]                log_code;
  logic        [NUM_PORTS-1:0][TLP_HDR_W-1:0] log_hdr;
  logic        [NUM_PORTS-1:0]                release_pending;

  // Registers to containment
  err_vec_t    [NUM_PORTS-1:0]                err_mask;
  err_vec_t    [NUM_PORTS-1:0]                err_clear;
  logic        [NUM_PORTS-1:0]                log_clear;
  logic        [NUM_PORTS-1:0]                release_port;

  modport regs(
      input state,
      input link_up,
      input err_status,
      input log_valid,
      input log_code,
      input log_hdr,
      input release_pending,
      output err_mask,
      output err_clear,
      output log_clear,
      output release_port
  );
  modport cont(
      output state,
      output link_up,
      output err_status,
      output log_valid,
      output log_code,
      output log_hdr,
      output release_pending,
      input err_mask,
      input err_clear,
      input log_clear,
      input release_port
  );
endinterface
