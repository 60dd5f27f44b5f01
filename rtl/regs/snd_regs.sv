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
  // PPROT carries no meaning for this register file
  // verilator lint_off UNUSEDSIGNAL
  `pragma diagnostic push
  `pragma diagnostic ignore="-Wunused-port"
  input  logic [2:0]                 apb_pprot,
  `pragma diagnostic pop
  // verilator lint_on UNUSEDSIGNAL
  output logic [APB_DATA_W-1:0]      apb_prdata,
  output logic                       apb_pready,
  output logic                       apb_pslverr,

  snd_cfg_if.regs                    cfg,
  snd_csr_if.regs                    csr,

  // Status inputs
  input  logic [NUM_PORTS-1:0]       idle,
  input  logic [NUM_PORTS-1:0][3:0]  intx
);

  // ===========================================================================
  // Address layout
  // ===========================================================================
  localparam int APB_STRB_W   = APB_DATA_W / 8;
  localparam int OFFSET_W     = 8;
  localparam int BLOCK_W      = APB_ADDR_W - OFFSET_W;
  localparam int WIN_REG_W    = 3;
  localparam int WIN_REGS     = 7;
  localparam int PRESCALE_W   = $clog2(TICK_CYCLES);

  typedef logic [PRESCALE_W-1:0] prescale_t;

  localparam prescale_t PRESCALE_LAST = prescale_t'(TICK_CYCLES - 1);
  localparam prescale_t PRESCALE_TICK = prescale_t'(TICK_CYCLES - 2);

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [OFFSET_W-1:0]   offset_t;
  typedef logic [BLOCK_W-1:0]    block_t;
  typedef logic [WIN_REG_W-1:0]  win_reg_t;

  localparam block_t  GLOBAL_BLOCK    = '0;

  // Global block
  localparam offset_t REG_ID          = 8'h00;
  localparam offset_t REG_ECAM        = 8'h04;
  localparam offset_t REG_DB_BASE_LO  = 8'h08;
  localparam offset_t REG_DB_BASE_HI  = 8'h0C;
  localparam offset_t REG_DB_LIMIT_LO = 8'h10;
  localparam offset_t REG_DB_LIMIT_HI = 8'h14;
  localparam offset_t REG_IRQ_STATUS  = 8'h18;

  // Port block
  localparam offset_t REG_CTRL        = 8'h00;
  localparam offset_t REG_BUS         = 8'h04;
  localparam offset_t REG_REQ_ID      = 8'h08;
  localparam offset_t REG_CTO         = 8'h0C;
  localparam offset_t REG_CRS_RETRY   = 8'h10;
  localparam offset_t REG_STATUS      = 8'h14;
  localparam offset_t REG_LINK_CTRL   = 8'h18;
  localparam offset_t REG_ERR_STATUS  = 8'h1C;
  localparam offset_t REG_ERR_MASK    = 8'h20;
  localparam offset_t REG_LOG_CTRL    = 8'h24;
  localparam offset_t REG_LOG_HDR0    = 8'h28;
  localparam offset_t REG_LOG_HDR1    = 8'h2C;
  localparam offset_t REG_LOG_HDR2    = 8'h30;
  localparam offset_t REG_LOG_HDR3    = 8'h34;

  // Window registers, 0x40 + 0x20 * window + 4 * index
  localparam logic [1:0] WIN_REGION   = 2'b01;
  localparam win_reg_t WIN_CTRL       = 3'd0;
  localparam win_reg_t WIN_BASE_LO    = 3'd1;
  localparam win_reg_t WIN_BASE_HI    = 3'd2;
  localparam win_reg_t WIN_LIMIT_LO   = 3'd3;
  localparam win_reg_t WIN_LIMIT_HI   = 3'd4;
  localparam win_reg_t WIN_OFFSET_LO  = 3'd5;
  localparam win_reg_t WIN_OFFSET_HI  = 3'd6;

  // ===========================================================================
  // Field masks and reset values
  // ===========================================================================
  localparam word_t ID_VALUE          = 32'h534E_0100;
  localparam word_t ECAM_MASK         = 32'h8000_0FFF;
  localparam word_t DB_BASE_LO_MASK   = 32'hFFFF_F001;
  localparam word_t PAGE_MASK         = 32'hFFFF_F000;
  localparam word_t ADDR_HI_MASK      = 32'h0000_00FF;
  localparam word_t CTRL_MASK         = 32'h0000_077F;
  localparam word_t BUS_MASK          = 32'h0000_FFFF;
  localparam word_t REQ_ID_MASK       = 32'h0000_FFFF;
  localparam word_t CRS_RETRY_MASK    = 32'h0000_00FF;
  localparam word_t ERR_MASK_MASK     = 32'h0000_3FFF;
  localparam word_t WIN_CTRL_MASK     = 32'h0000_0001;
  localparam word_t OFFSET_HI_MASK    = 32'hFFFF_FFFF;

  localparam word_t CTRL_RESET        = 32'h0000_0004;
  localparam word_t CRS_RETRY_RESET   = 32'h0000_0008;
  localparam word_t REQ_ID_RESET [NUM_PORTS] = '{32'h0000_0008, 32'h0000_0010};

  // Global fields
  localparam int ECAM_ENABLE_BIT      = 31;
  localparam int DB_ENABLE_BIT        = 0;
  localparam int PAGE_LSB             = 12;
  localparam int ADDR_HI_W            = 8;

  // CTRL fields
  localparam int CTRL_MPS_BIT         = 0;
  localparam int CTRL_MRRS_LSB        = 1;
  localparam int CTRL_RCB_BIT         = 3;
  localparam int CTRL_RO_EN_BIT       = 4;
  localparam int CTRL_IDO_EN_BIT      = 5;
  localparam int CTRL_CRS_VIS_BIT     = 6;
  localparam int CTRL_TRIGGER_LSB     = 8;
  localparam int CTRL_RESP_ONES_BIT   = 10;

  // STATUS and LOG_CTRL fields
  localparam int STATUS_LINK_UP_BIT   = 0;
  localparam int STATUS_CONTAINED_BIT = 1;
  localparam int STATUS_STATE_LSB     = 2;
  localparam int STATUS_IDLE_BIT      = 4;
  localparam int STATUS_RELEASE_BIT   = 5;
  localparam int STATUS_INTX_LSB      = 8;
  localparam int LINK_RELEASE_BIT     = 0;
  localparam int LOG_VALID_BIT        = 0;
  localparam int LOG_CODE_LSB         = 4;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic logic [CTO_W-1:0] cto_clamp(input logic [CTO_W-1:0] value);
    if (value < CTO_MIN_US) begin
      return CTO_MIN_US;
    end
    if (value > CTO_MAX_US) begin
      return CTO_MAX_US;
    end
    return value;
  endfunction

  function automatic word_t win_mask(input win_reg_t index);
    case (index)
      WIN_CTRL:      return WIN_CTRL_MASK;
      WIN_BASE_HI,
      WIN_LIMIT_HI:  return ADDR_HI_MASK;
      WIN_OFFSET_HI: return OFFSET_HI_MASK;
      default:       return PAGE_MASK;
    endcase
  endfunction

  // ===========================================================================
  // APB access decode
  // ===========================================================================
  logic                  access;
  logic                  write_en;
  block_t                block;
  offset_t               offset;
  logic                  global_write;
  logic [NUM_PORTS-1:0]  port_write;
  logic                  win_hit;
  logic                  win_index;
  win_reg_t              win_reg;
  word_t                 wr_keep;
  word_t                 wr_data;

  assign access       = rst_n & apb_psel & apb_penable;
  assign write_en     = access & apb_pwrite;
  assign block        = apb_paddr[APB_ADDR_W-1:OFFSET_W];
  assign offset       = apb_paddr[OFFSET_W-1:0];
  assign global_write = write_en & (block == GLOBAL_BLOCK);

  assign win_index    = offset[WIN_REG_W+2];
  assign win_reg      = offset[WIN_REG_W+1:2];
  assign win_hit      = (offset[OFFSET_W-1-:2] == WIN_REGION) &&
                        (offset[1:0] == 2'b00) &&
                        (win_reg < win_reg_t'(WIN_REGS));

  // Byte strobes
  always_comb begin
    for (int b = 0; b < APB_STRB_W; b++) begin
      wr_keep[8*b+:8] = {8{~apb_pstrb[b]}};
    end
  end

  assign wr_data      = apb_pwdata & ~wr_keep;

  // ===========================================================================
  // Global registers
  // ===========================================================================
  word_t ecam_q;
  word_t db_base_lo_q;
  word_t db_base_hi_q;
  word_t db_limit_lo_q;
  word_t db_limit_hi_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecam_q        <= '0;
      db_base_lo_q  <= '0;
      db_base_hi_q  <= '0;
      db_limit_lo_q <= '0;
      db_limit_hi_q <= '0;
    end else if (global_write) begin
      case (offset)
        REG_ECAM:        ecam_q        <= ((ecam_q & wr_keep) | wr_data) & ECAM_MASK;
        REG_DB_BASE_LO:  db_base_lo_q  <= ((db_base_lo_q & wr_keep) | wr_data) & DB_BASE_LO_MASK;
        REG_DB_BASE_HI:  db_base_hi_q  <= ((db_base_hi_q & wr_keep) | wr_data) & ADDR_HI_MASK;
        REG_DB_LIMIT_LO: db_limit_lo_q <= ((db_limit_lo_q & wr_keep) | wr_data) & PAGE_MASK;
        REG_DB_LIMIT_HI: db_limit_hi_q <= ((db_limit_hi_q & wr_keep) | wr_data) & ADDR_HI_MASK;
        default: ;
      endcase
    end
  end

  glb_cfg_t glb_cfg;

  always_comb begin
    glb_cfg.ecam_enable = ecam_q[ECAM_ENABLE_BIT];
    glb_cfg.ecam_base   = ecam_q[$bits(glb_cfg.ecam_base)-1:0];
    glb_cfg.db_enable   = db_base_lo_q[DB_ENABLE_BIT];
    glb_cfg.db_base     = {db_base_hi_q[ADDR_HI_W-1:0], db_base_lo_q[APB_DATA_W-1:PAGE_LSB]};
    glb_cfg.db_limit    = {db_limit_hi_q[ADDR_HI_W-1:0], db_limit_lo_q[APB_DATA_W-1:PAGE_LSB]};
  end

  assign cfg.glb = glb_cfg;

  // ===========================================================================
  // Port registers
  // ===========================================================================
  word_t     [NUM_PORTS-1:0]                       ctrl_q;
  word_t     [NUM_PORTS-1:0]                       bus_q;
  word_t     [NUM_PORTS-1:0]                       req_id_q;
  logic      [NUM_PORTS-1:0][CTO_W-1:0]            cto_q;
  word_t     [NUM_PORTS-1:0]                       crs_retry_q;
  word_t     [NUM_PORTS-1:0]                       err_mask_q;
  word_t     [NUM_PORTS-1:0][NUM_WINDOWS-1:0][WIN_REGS-1:0] win_q;
  port_cfg_t [NUM_PORTS-1:0]                       port_cfg;
  word_t     [NUM_PORTS-1:0]                       port_rdata;
  logic      [NUM_PORTS-1:0]                       port_hit;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    word_t status_word;
    word_t log_ctrl_word;
    logic [CTO_W-1:0] cto_written;

    assign port_write[p] = write_en & (block == block_t'(p + 1));
    assign cto_written   = (cto_q[p] & wr_keep[CTO_W-1:0]) | wr_data[CTO_W-1:0];

    // Register write
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ctrl_q[p]      <= CTRL_RESET;
        bus_q[p]       <= '0;
        req_id_q[p]    <= REQ_ID_RESET[p];
        cto_q[p]       <= CTO_MAX_US;
        crs_retry_q[p] <= CRS_RETRY_RESET;
        err_mask_q[p]  <= '0;
        win_q[p]       <= '0;
      end else if (port_write[p]) begin
        case (offset)
          REG_CTRL:      ctrl_q[p]      <= ((ctrl_q[p] & wr_keep) | wr_data) & CTRL_MASK;
          REG_BUS:       bus_q[p]       <= ((bus_q[p] & wr_keep) | wr_data) & BUS_MASK;
          REG_REQ_ID:    req_id_q[p]    <= ((req_id_q[p] & wr_keep) | wr_data) & REQ_ID_MASK;
          REG_CTO:       cto_q[p]       <= cto_clamp(cto_written);
          REG_CRS_RETRY: crs_retry_q[p] <= ((crs_retry_q[p] & wr_keep) | wr_data) & CRS_RETRY_MASK;
          REG_ERR_MASK:  err_mask_q[p]  <= ((err_mask_q[p] & wr_keep) | wr_data) & ERR_MASK_MASK;
          default: begin
            if (win_hit) begin
              win_q[p][win_index][win_reg] <=
                  ((win_q[p][win_index][win_reg] & wr_keep) | wr_data) & win_mask(win_reg);
            end
          end
        endcase
      end
    end

    // Pulses to containment. They are driven in the access phase itself, so
    // containment applies them at the write edge and the next read sees the result.
    assign csr.err_clear[p]    = (port_write[p] && offset == REG_ERR_STATUS) ?
                                 wr_data[ERR_NUM-1:0] : '0;
    assign csr.log_clear[p]    = port_write[p] && offset == REG_LOG_CTRL &&
                                 wr_data[LOG_VALID_BIT];
    assign csr.release_port[p] = port_write[p] && offset == REG_LINK_CTRL &&
                                 wr_data[LINK_RELEASE_BIT];
    assign csr.err_mask[p]     = err_mask_q[p][ERR_NUM-1:0];

    // Modes seen by the units
    always_comb begin
      port_cfg[p].sec_bus   = bus_q[p][7:0];
      port_cfg[p].sub_bus   = bus_q[p][15:8];
      port_cfg[p].req_id    = req_id_q[p][15:0];
      port_cfg[p].mps       = mps_e'(ctrl_q[p][CTRL_MPS_BIT]);
      port_cfg[p].mrrs      = (ctrl_q[p][CTRL_MRRS_LSB+:2] == 2'd3) ?
                              MRRS_512 : mrrs_e'(ctrl_q[p][CTRL_MRRS_LSB+:2]);
      port_cfg[p].rcb       = rcb_e'(ctrl_q[p][CTRL_RCB_BIT]);
      port_cfg[p].ro_en     = ctrl_q[p][CTRL_RO_EN_BIT];
      port_cfg[p].ido_en    = ctrl_q[p][CTRL_IDO_EN_BIT];
      port_cfg[p].crs_vis   = ctrl_q[p][CTRL_CRS_VIS_BIT];
      port_cfg[p].crs_retry = crs_retry_q[p][CRS_RETRY_W-1:0];
      port_cfg[p].cto_us    = cto_q[p];
      port_cfg[p].trigger   = (ctrl_q[p][CTRL_TRIGGER_LSB+:2] == 2'd3) ?
                              TRIG_OFF : trigger_e'(ctrl_q[p][CTRL_TRIGGER_LSB+:2]);
      port_cfg[p].resp_ones = ctrl_q[p][CTRL_RESP_ONES_BIT];
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        port_cfg[p].win[w].enable = win_q[p][w][WIN_CTRL][0];
        port_cfg[p].win[w].base   = {win_q[p][w][WIN_BASE_HI][ADDR_HI_W-1:0],
                                     win_q[p][w][WIN_BASE_LO][APB_DATA_W-1:PAGE_LSB]};
        port_cfg[p].win[w].limit  = {win_q[p][w][WIN_LIMIT_HI][ADDR_HI_W-1:0],
                                     win_q[p][w][WIN_LIMIT_LO][APB_DATA_W-1:PAGE_LSB]};
        port_cfg[p].win[w].offset = {win_q[p][w][WIN_OFFSET_HI],
                                     win_q[p][w][WIN_OFFSET_LO][APB_DATA_W-1:PAGE_LSB]};
      end
    end

    // Read-only words
    always_comb begin
      status_word                                = '0;
      status_word[STATUS_LINK_UP_BIT]            = csr.link_up[p];
      status_word[STATUS_CONTAINED_BIT]          = csr.state[p] == PST_CONTAINED;
      status_word[STATUS_STATE_LSB+:2]           = csr.state[p];
      status_word[STATUS_IDLE_BIT]               = idle[p];
      status_word[STATUS_RELEASE_BIT]            = csr.release_pending[p];
      status_word[STATUS_INTX_LSB+:4]            = intx[p];

      log_ctrl_word                              = '0;
      log_ctrl_word[LOG_VALID_BIT]               = csr.log_valid[p];
      log_ctrl_word[LOG_CODE_LSB+:$bits(err_code_e)] = csr.log_code[p];
    end

    // Read mux
    always_comb begin
      port_rdata[p] = '0;
      port_hit[p]   = 1'b1;
      case (offset)
        REG_CTRL:       port_rdata[p] = ctrl_q[p];
        REG_BUS:        port_rdata[p] = bus_q[p];
        REG_REQ_ID:     port_rdata[p] = req_id_q[p];
        REG_CTO:        port_rdata[p] = word_t'(cto_q[p]);
        REG_CRS_RETRY:  port_rdata[p] = crs_retry_q[p];
        REG_STATUS:     port_rdata[p] = status_word;
        REG_LINK_CTRL:  port_rdata[p] = '0;
        REG_ERR_STATUS: port_rdata[p] = word_t'(csr.err_status[p]);
        REG_ERR_MASK:   port_rdata[p] = err_mask_q[p];
        REG_LOG_CTRL:   port_rdata[p] = log_ctrl_word;
        REG_LOG_HDR0:   port_rdata[p] = csr.log_hdr[p][DW0+:APB_DATA_W];
        REG_LOG_HDR1:   port_rdata[p] = csr.log_hdr[p][DW1+:APB_DATA_W];
        REG_LOG_HDR2:   port_rdata[p] = csr.log_hdr[p][DW2+:APB_DATA_W];
        REG_LOG_HDR3:   port_rdata[p] = csr.log_hdr[p][DW3+:APB_DATA_W];
        default: begin
          port_hit[p] = win_hit;
          if (win_hit) begin
            port_rdata[p] = win_q[p][win_index][win_reg];
          end
        end
      endcase
    end
  end

  assign cfg.port = port_cfg;

  // ===========================================================================
  // Read data
  // ===========================================================================
  word_t                irq_status_word;
  word_t                read_word;
  logic                 read_hit;
  word_t                read_data_q;
  logic                 read_error_q;

  always_comb begin
    irq_status_word = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      irq_status_word[p] = |(csr.err_status[p] & ~err_mask_q[p][ERR_NUM-1:0]);
    end
  end

  always_comb begin
    read_word = '0;
    read_hit  = 1'b0;
    if (block == GLOBAL_BLOCK) begin
      read_hit = 1'b1;
      case (offset)
        REG_ID:          read_word = ID_VALUE;
        REG_ECAM:        read_word = ecam_q;
        REG_DB_BASE_LO:  read_word = db_base_lo_q;
        REG_DB_BASE_HI:  read_word = db_base_hi_q;
        REG_DB_LIMIT_LO: read_word = db_limit_lo_q;
        REG_DB_LIMIT_HI: read_word = db_limit_hi_q;
        REG_IRQ_STATUS:  read_word = irq_status_word;
        default:         read_hit  = 1'b0;
      endcase
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (block == block_t'(p + 1)) begin
        read_word = port_rdata[p];
        read_hit  = port_hit[p];
      end
    end
  end

  // The address is stable from the setup phase, so read data and the decode error
  // are captured every cycle and presented from flops in the access phase. They
  // carry no reset because the setup phase always loads them, also when that
  // setup phase is the last cycle of reset.
  always_ff @(posedge clk) begin
    read_data_q  <= read_word;
    read_error_q <= ~read_hit;
  end

  assign apb_prdata  = read_data_q;
  assign apb_pready  = access;
  assign apb_pslverr = access & read_error_q;

  // ===========================================================================
  // 1 us tick
  // ===========================================================================
  prescale_t             prescale_q;
  logic                  tick_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prescale_q <= '0;
      tick_q     <= 1'b0;
    end else begin
      prescale_q <= (prescale_q == PRESCALE_LAST) ? '0 : prescale_q + 1'b1;
      tick_q     <= prescale_q == PRESCALE_TICK;
    end
  end

  assign cfg.tick = tick_q;

endmodule
