// Register block behind the AXI4-Lite slave.
module chr_regs
  import chr_pkg::*;
(
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // REGISTER SLAVE
    input  logic                      s_axil_awvalid_i,
    output logic                      s_axil_awready_o,
    input  logic [  RegAddrWidth-1:0] s_axil_awaddr_i,
    /* verilator lint_off UNUSEDSIGNAL */  // protection bits are ignored
    input  logic [               2:0] s_axil_awprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      s_axil_wvalid_i,
    output logic                      s_axil_wready_o,
    input  logic [  RegDataWidth-1:0] s_axil_wdata_i,
    input  logic [RegDataWidth/8-1:0] s_axil_wstrb_i,
    output logic                      s_axil_bvalid_o,
    input  logic                      s_axil_bready_i,
    output logic [               1:0] s_axil_bresp_o,
    input  logic                      s_axil_arvalid_i,
    output logic                      s_axil_arready_o,
    input  logic [  RegAddrWidth-1:0] s_axil_araddr_i,
    /* verilator lint_off UNUSEDSIGNAL */  // protection bits are ignored
    input  logic [               2:0] s_axil_arprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      s_axil_rvalid_o,
    input  logic                      s_axil_rready_i,
    output logic [  RegDataWidth-1:0] s_axil_rdata_o,
    output logic [               1:0] s_axil_rresp_o,

    // CONFIGURATION
    output ctx_cfg_t    [NumContexts-1:0] cfg_o,
    output global_cfg_t                   gcfg_o,

    // CONTEXT RESET
    output logic [NumContexts-1:0] ctx_reset_o,
    input  logic [NumContexts-1:0] ctx_reset_done_i,

    // STATUS AND EVENTS
    input logic       [NumContexts-1:0][15:0] ring_tail_i,
    input logic       [NumContexts-1:0]       pass_done_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the array index already names the context
    input fault_evt_t [NumContexts-1:0]       fault_rec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [NumContexts-1:0]       tile_cnt_i,
    input logic       [   NumLanes-1:0]       quad_cnt_valid_i,
    input ctx_t       [   NumLanes-1:0]       quad_cnt_ctx_i,
    input logic       [NumTexUnits-1:0]       texel_cnt_valid_i,
    input ctx_t       [NumTexUnits-1:0]       texel_cnt_ctx_i,
    input logic       [NumTexUnits-1:0][TexelCntWidth-1:0] texel_cnt_i,

    // INTERRUPTS
    output logic [NumContexts-1:0] irq_o
);

  `include "chr_assert.svh"

  // REGISTER MAP
  localparam logic [3:0] GlobalPage = 4'hF;
  localparam logic [31:0] IdValue = 32'h4348_5242;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqFault = 1;
  localparam logic [4:0] MaxRingLog2 = 5'd16;
  localparam logic [6:0] MaxMissShare = 7'd64;
  localparam logic [8:0] MaxQuadQuota = 9'd256;

  localparam logic [31:0] BuildValue = {
    4'd0, 8'(AxiBeatBytes), 3'd0, 5'(MaxAniso), 4'(NumContexts), 4'(NumTexUnits), 4'(NumLanes)
  };

  typedef enum logic [5:0] {
    REG_NONE,
    REG_RING_BASE,
    REG_RING_SIZE,
    REG_RING_HEAD,
    REG_RING_TAIL,
    REG_CTRL,
    REG_WEIGHT,
    REG_PRIO_BURST,
    REG_WIN_BASE,
    REG_WIN_LIMIT,
    REG_WIN_PERM,
    REG_REG_RATE,
    REG_REG_BURST,
    REG_TEX_WAYS,
    REG_MISS_SHARE,
    REG_QUAD_QUOTA,
    REG_SAVE_BASE,
    REG_SAVE_SIZE,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_FAULT_CAUSE,
    REG_FAULT_ADDR,
    REG_TILE_COUNT,
    REG_QUAD_COUNT,
    REG_TEXEL_COUNT,
    REG_ID,
    REG_BUILD,
    REG_GCTRL,
    REG_IRQ_SUMMARY
  } reg_e;

  typedef struct packed {
    reg_e       id;
    logic       global_page;
    ctx_t       ctx;
    logic [1:0] win;
  } decode_t;

  function automatic decode_t decode(input logic [RegAddrWidth-1:0] addr);
    decode_t result;
    logic [3:0] page;
    logic [7:0] offset;
    page = addr[11:8];
    offset = addr[7:0];
    result.id = REG_NONE;
    result.global_page = (page == GlobalPage);
    result.ctx = ctx_t'(page);
    result.win = 2'(offset[5:4] - 2'd2);

    if (addr[1:0] != 2'b00) begin
      result.id = REG_NONE;
    end else if (result.global_page) begin
      unique case (offset)
        8'h00:   result.id = REG_ID;
        8'h04:   result.id = REG_BUILD;
        8'h08:   result.id = REG_GCTRL;
        8'h0C:   result.id = REG_IRQ_SUMMARY;
        default: result.id = REG_NONE;
      endcase
    end else if (32'(page) < NumContexts) begin
      if (offset >= 8'h20 && offset < 8'h60) begin
        unique case (offset[3:0])
          4'h0:    result.id = REG_WIN_BASE;
          4'h4:    result.id = REG_WIN_LIMIT;
          4'h8:    result.id = REG_WIN_PERM;
          default: result.id = REG_NONE;
        endcase
      end else begin
        unique case (offset)
          8'h00:   result.id = REG_RING_BASE;
          8'h04:   result.id = REG_RING_SIZE;
          8'h08:   result.id = REG_RING_HEAD;
          8'h0C:   result.id = REG_RING_TAIL;
          8'h10:   result.id = REG_CTRL;
          8'h14:   result.id = REG_WEIGHT;
          8'h18:   result.id = REG_PRIO_BURST;
          8'h60:   result.id = REG_REG_RATE;
          8'h64:   result.id = REG_REG_BURST;
          8'h68:   result.id = REG_TEX_WAYS;
          8'h6C:   result.id = REG_MISS_SHARE;
          8'h70:   result.id = REG_QUAD_QUOTA;
          8'h74:   result.id = REG_SAVE_BASE;
          8'h78:   result.id = REG_SAVE_SIZE;
          8'h80:   result.id = REG_IRQ_STATUS;
          8'h84:   result.id = REG_IRQ_ENABLE;
          8'h88:   result.id = REG_FAULT_CAUSE;
          8'h8C:   result.id = REG_FAULT_ADDR;
          8'h90:   result.id = REG_TILE_COUNT;
          8'h94:   result.id = REG_QUAD_COUNT;
          8'h98:   result.id = REG_TEXEL_COUNT;
          default: result.id = REG_NONE;
        endcase
      end
    end
    return result;
  endfunction

  function automatic logic read_only(input reg_e id);
    return id inside {REG_RING_TAIL, REG_FAULT_CAUSE, REG_FAULT_ADDR, REG_TILE_COUNT,
        REG_QUAD_COUNT, REG_TEXEL_COUNT, REG_ID, REG_BUILD, REG_IRQ_SUMMARY};
  endfunction

  function automatic ctx_cfg_t cfg_reset_value();
    ctx_cfg_t value;
    value = '0;
    value.weight = 4'd1;
    value.way_mask = 8'hFF;
    value.miss_share = 7'd64;
    value.quad_quota = 9'd256;
    return value;
  endfunction

  localparam ctx_cfg_t CfgReset = cfg_reset_value();

  // STATE
  logic active_q;  // low in reset and for the first clock after it
  logic aw_valid_d;
  logic aw_valid_q;
  logic [RegAddrWidth-1:0] aw_addr_d;
  logic [RegAddrWidth-1:0] aw_addr_q;
  logic w_valid_d;
  logic w_valid_q;
  logic [RegDataWidth-1:0] w_data_d;
  logic [RegDataWidth-1:0] w_data_q;
  logic [RegDataWidth/8-1:0] w_strb_d;
  logic [RegDataWidth/8-1:0] w_strb_q;
  logic b_valid_d;
  logic b_valid_q;
  logic [1:0] b_resp_d;
  logic [1:0] b_resp_q;
  logic ar_valid_d;
  logic ar_valid_q;
  logic [RegAddrWidth-1:0] ar_addr_d;
  logic [RegAddrWidth-1:0] ar_addr_q;
  logic r_valid_d;
  logic r_valid_q;
  logic [RegDataWidth-1:0] r_data_d;
  logic [RegDataWidth-1:0] r_data_q;
  logic [1:0] r_resp_d;
  logic [1:0] r_resp_q;

  ctx_cfg_t [NumContexts-1:0] cfg_d;
  ctx_cfg_t [NumContexts-1:0] cfg_q;
  logic [NumContexts-1:0] reset_d;  // CTRL.RESET
  logic [NumContexts-1:0] reset_q;
  logic [NumContexts-1:0][1:0] irq_status_d;
  logic [NumContexts-1:0][1:0] irq_status_q;
  logic [NumContexts-1:0][1:0] irq_enable_d;
  logic [NumContexts-1:0][1:0] irq_enable_q;
  fault_cause_e [NumContexts-1:0] fault_cause_d;
  fault_cause_e [NumContexts-1:0] fault_cause_q;
  addr_t [NumContexts-1:0] fault_addr_d;
  addr_t [NumContexts-1:0] fault_addr_q;
  logic [NumContexts-1:0][31:0] tile_count_d;
  logic [NumContexts-1:0][31:0] tile_count_q;
  logic [NumContexts-1:0][31:0] quad_count_d;
  logic [NumContexts-1:0][31:0] quad_count_q;
  logic [NumContexts-1:0][31:0] texel_count_d;
  logic [NumContexts-1:0][31:0] texel_count_q;
  global_cfg_t gcfg_d;
  global_cfg_t gcfg_q;

  // HANDSHAKES
  logic aw_accept;
  logic w_accept;
  logic ar_accept;
  logic write_fire;
  logic read_fire;

  assign s_axil_awready_o = active_q && !aw_valid_q && !b_valid_q;
  assign s_axil_wready_o = active_q && !w_valid_q && !b_valid_q;
  assign s_axil_arready_o = active_q && !ar_valid_q && !r_valid_q;
  assign aw_accept = s_axil_awvalid_i && s_axil_awready_o;
  assign w_accept = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_accept = s_axil_arvalid_i && s_axil_arready_o;

  // A write executes once both its halves are in, and a read once its address is.
  assign write_fire = aw_valid_q && w_valid_q && !b_valid_q;
  assign read_fire = ar_valid_q && !r_valid_q;

  // WRITE CHECK
  decode_t wr_dec;
  logic [31:0] wdata;
  logic [4:0] wr_ring_log2;
  logic wr_range_error;
  logic wr_error;
  logic wr_enable;

  assign wr_dec = decode(aw_addr_q);
  assign wdata = w_data_q;
  assign wr_ring_log2 = cfg_q[wr_dec.ctx].ring_log2size;

  always_comb begin
    unique case (wr_dec.id)
      REG_RING_SIZE:  wr_range_error = (wdata[4:0] > MaxRingLog2);
      REG_RING_HEAD:  wr_range_error = ((32'(wdata[15:0]) >> wr_ring_log2) != '0);
      REG_WEIGHT:     wr_range_error = (wdata[3:0] == '0);
      REG_TEX_WAYS:   wr_range_error = (wdata[7:0] == '0);  // each bit names one of eight ways
      REG_MISS_SHARE: wr_range_error = (wdata[6:0] == '0) || (wdata[6:0] > MaxMissShare);
      REG_QUAD_QUOTA: wr_range_error = (wdata[8:0] == '0) || (wdata[8:0] > MaxQuadQuota);
      default:        wr_range_error = 1'b0;
    endcase
  end

  assign wr_error = (wr_dec.id == REG_NONE) || (w_strb_q != '1) || read_only(
      wr_dec.id
  ) || (!wr_dec.global_page && reset_q[wr_dec.ctx]) || wr_range_error;
  assign wr_enable = write_fire && !wr_error;

  // CONTEXT REGISTERS
  always_comb begin
    for (int unsigned c = 0; c < NumContexts; c++) begin
      logic selected;
      logic [31:0] quad_add;
      logic [31:0] texel_add;

      cfg_d[c] = cfg_q[c];
      reset_d[c] = reset_q[c];
      irq_status_d[c] = irq_status_q[c];
      irq_enable_d[c] = irq_enable_q[c];
      fault_cause_d[c] = fault_cause_q[c];
      fault_addr_d[c] = fault_addr_q[c];

      // Register writes
      selected = wr_enable && !wr_dec.global_page && (wr_dec.ctx == ctx_t'(c));
      if (selected) begin
        unique case (wr_dec.id)
          REG_RING_BASE: cfg_d[c].ring_base = {wdata[31:6], 6'd0};
          REG_RING_SIZE: cfg_d[c].ring_log2size = wdata[4:0];
          REG_RING_HEAD: cfg_d[c].ring_head = wdata[15:0];
          REG_CTRL: begin
            cfg_d[c].enable = wdata[0];
            cfg_d[c].priority_ctx = wdata[1];
            if (wdata[2]) begin
              reset_d[c] = 1'b1;
            end
          end
          REG_WEIGHT: cfg_d[c].weight = wdata[3:0];
          REG_PRIO_BURST: cfg_d[c].prio_burst = wdata[15:0];
          REG_WIN_BASE: cfg_d[c].win[wr_dec.win].base = wdata;
          REG_WIN_LIMIT: cfg_d[c].win[wr_dec.win].limit = wdata;
          REG_WIN_PERM: begin
            cfg_d[c].win[wr_dec.win].rd = wdata[0];
            cfg_d[c].win[wr_dec.win].wr = wdata[1];
          end
          REG_REG_RATE: cfg_d[c].reg_rate = wdata[15:0];
          REG_REG_BURST: cfg_d[c].reg_burst = wdata[15:0];
          REG_TEX_WAYS: cfg_d[c].way_mask = wdata[7:0];
          REG_MISS_SHARE: cfg_d[c].miss_share = wdata[6:0];
          REG_QUAD_QUOTA: cfg_d[c].quad_quota = wdata[8:0];
          REG_SAVE_BASE: cfg_d[c].save_base = {wdata[31:6], 6'd0};
          REG_SAVE_SIZE: cfg_d[c].save_size = {wdata[31:6], 6'd0};
          REG_IRQ_STATUS: irq_status_d[c] = irq_status_q[c] & ~wdata[1:0];
          REG_IRQ_ENABLE: irq_enable_d[c] = wdata[1:0];
          default: ;
        endcase
      end

      // Events set status after a clear in the same clock, so none is lost.
      if (pass_done_i[c]) begin
        irq_status_d[c][IrqDone] = 1'b1;
      end
      if (fault_rec_i[c].valid) begin
        irq_status_d[c][IrqFault] = 1'b1;
        if (fault_cause_q[c] == FAULT_NONE) begin
          fault_cause_d[c] = fault_rec_i[c].cause;
          fault_addr_d[c]  = fault_rec_i[c].addr;
        end
      end

      // Counters
      quad_add = '0;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (quad_cnt_valid_i[lane] && quad_cnt_ctx_i[lane] == ctx_t'(c)) begin
          quad_add = quad_add + 32'd1;
        end
      end
      texel_add = '0;
      for (int unsigned unit = 0; unit < NumTexUnits; unit++) begin
        if (texel_cnt_valid_i[unit] && texel_cnt_ctx_i[unit] == ctx_t'(c)) begin
          texel_add = texel_add + 32'(texel_cnt_i[unit]);
        end
      end
      tile_count_d[c]  = tile_count_q[c] + 32'(tile_cnt_i[c]);
      quad_count_d[c]  = quad_count_q[c] + quad_add;
      texel_count_d[c] = texel_count_q[c] + texel_add;

      // Context reset completion
      if (ctx_reset_done_i[c]) begin
        cfg_d[c].ring_head = '0;
        cfg_d[c].enable = 1'b0;
        reset_d[c] = 1'b0;
        irq_status_d[c] = '0;
        fault_cause_d[c] = FAULT_NONE;
        fault_addr_d[c] = '0;
        tile_count_d[c] = '0;
        quad_count_d[c] = '0;
        texel_count_d[c] = '0;
      end
    end
  end

  // GLOBAL REGISTERS
  always_comb begin
    gcfg_d = gcfg_q;
    if (wr_enable && wr_dec.global_page && wr_dec.id == REG_GCTRL) begin
      gcfg_d.hiz_disable = wdata[0];
    end
  end

  // READ DATA
  /* verilator lint_off UNUSEDSIGNAL */  // the register id already tells the page kind
  decode_t rd_dec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] rd_value;
  ctx_cfg_t rd_cfg;
  logic [1:0] rd_win;

  assign rd_dec = decode(ar_addr_q);
  assign rd_cfg = cfg_q[rd_dec.ctx];
  assign rd_win = rd_dec.win;

  always_comb begin
    rd_value = '0;
    unique case (rd_dec.id)
      REG_RING_BASE:   rd_value = {rd_cfg.ring_base[31:6], 6'd0};
      REG_RING_SIZE:   rd_value = 32'(rd_cfg.ring_log2size);
      REG_RING_HEAD:   rd_value = 32'(rd_cfg.ring_head);
      REG_RING_TAIL:   rd_value = 32'(ring_tail_i[rd_dec.ctx]);
      REG_CTRL:        rd_value = {29'd0, reset_q[rd_dec.ctx], rd_cfg.priority_ctx, rd_cfg.enable};
      REG_WEIGHT:      rd_value = 32'(rd_cfg.weight);
      REG_PRIO_BURST:  rd_value = 32'(rd_cfg.prio_burst);
      REG_WIN_BASE:    rd_value = rd_cfg.win[rd_win].base;
      REG_WIN_LIMIT:   rd_value = rd_cfg.win[rd_win].limit;
      REG_WIN_PERM:    rd_value = {30'd0, rd_cfg.win[rd_win].wr, rd_cfg.win[rd_win].rd};
      REG_REG_RATE:    rd_value = 32'(rd_cfg.reg_rate);
      REG_REG_BURST:   rd_value = 32'(rd_cfg.reg_burst);
      REG_TEX_WAYS:    rd_value = 32'(rd_cfg.way_mask);
      REG_MISS_SHARE:  rd_value = 32'(rd_cfg.miss_share);
      REG_QUAD_QUOTA:  rd_value = 32'(rd_cfg.quad_quota);
      REG_SAVE_BASE:   rd_value = {rd_cfg.save_base[31:6], 6'd0};
      REG_SAVE_SIZE:   rd_value = {rd_cfg.save_size[31:6], 6'd0};
      REG_IRQ_STATUS:  rd_value = 32'(irq_status_q[rd_dec.ctx]);
      REG_IRQ_ENABLE:  rd_value = 32'(irq_enable_q[rd_dec.ctx]);
      REG_FAULT_CAUSE: rd_value = 32'(fault_cause_q[rd_dec.ctx]);
      REG_FAULT_ADDR:  rd_value = fault_addr_q[rd_dec.ctx];
      REG_TILE_COUNT:  rd_value = tile_count_q[rd_dec.ctx];
      REG_QUAD_COUNT:  rd_value = quad_count_q[rd_dec.ctx];
      REG_TEXEL_COUNT: rd_value = texel_count_q[rd_dec.ctx];
      REG_ID:          rd_value = IdValue;
      REG_BUILD:       rd_value = BuildValue;
      REG_GCTRL:       rd_value = 32'(gcfg_q.hiz_disable);
      REG_IRQ_SUMMARY: rd_value = 32'(irq_o);
      default:         rd_value = '0;
    endcase
  end

  // CHANNEL SLOTS
  always_comb begin
    aw_valid_d = aw_valid_q;
    aw_addr_d  = aw_addr_q;
    w_valid_d  = w_valid_q;
    w_data_d   = w_data_q;
    w_strb_d   = w_strb_q;
    b_valid_d  = b_valid_q;
    b_resp_d   = b_resp_q;
    ar_valid_d = ar_valid_q;
    ar_addr_d  = ar_addr_q;
    r_valid_d  = r_valid_q;
    r_data_d   = r_data_q;
    r_resp_d   = r_resp_q;

    if (aw_accept) begin
      aw_valid_d = 1'b1;
      aw_addr_d  = s_axil_awaddr_i;
    end
    if (w_accept) begin
      w_valid_d = 1'b1;
      w_data_d  = s_axil_wdata_i;
      w_strb_d  = s_axil_wstrb_i;
    end
    if (s_axil_bvalid_o && s_axil_bready_i) begin
      b_valid_d = 1'b0;
    end
    if (write_fire) begin
      aw_valid_d = 1'b0;
      w_valid_d  = 1'b0;
      b_valid_d  = 1'b1;
      b_resp_d   = wr_error ? RespSlvErr : RespOkay;
    end

    if (ar_accept) begin
      ar_valid_d = 1'b1;
      ar_addr_d  = s_axil_araddr_i;
    end
    if (s_axil_rvalid_o && s_axil_rready_i) begin
      r_valid_d = 1'b0;
    end
    if (read_fire) begin
      ar_valid_d = 1'b0;
      r_valid_d  = 1'b1;
      r_data_d   = (rd_dec.id == REG_NONE) ? '0 : rd_value;
      r_resp_d   = (rd_dec.id == REG_NONE) ? RespSlvErr : RespOkay;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
      w_valid_q  <= 1'b0;
      w_data_q   <= '0;
      w_strb_q   <= '0;
      b_valid_q  <= 1'b0;
      b_resp_q   <= RespOkay;
      ar_valid_q <= 1'b0;
      ar_addr_q  <= '0;
      r_valid_q  <= 1'b0;
      r_data_q   <= '0;
      r_resp_q   <= RespOkay;
    end else begin
      active_q   <= 1'b1;
      aw_valid_q <= aw_valid_d;
      aw_addr_q  <= aw_addr_d;
      w_valid_q  <= w_valid_d;
      w_data_q   <= w_data_d;
      w_strb_q   <= w_strb_d;
      b_valid_q  <= b_valid_d;
      b_resp_q   <= b_resp_d;
      ar_valid_q <= ar_valid_d;
      ar_addr_q  <= ar_addr_d;
      r_valid_q  <= r_valid_d;
      r_data_q   <= r_data_d;
      r_resp_q   <= r_resp_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q         <= {NumContexts{CfgReset}};
      reset_q       <= '0;
      irq_status_q  <= '0;
      irq_enable_q  <= '0;
      fault_cause_q <= {NumContexts{FAULT_NONE}};
      fault_addr_q  <= '0;
      tile_count_q  <= '0;
      quad_count_q  <= '0;
      texel_count_q <= '0;
      gcfg_q        <= '0;
    end else begin
      cfg_q         <= cfg_d;
      reset_q       <= reset_d;
      irq_status_q  <= irq_status_d;
      irq_enable_q  <= irq_enable_d;
      fault_cause_q <= fault_cause_d;
      fault_addr_q  <= fault_addr_d;
      tile_count_q  <= tile_count_d;
      quad_count_q  <= quad_count_d;
      texel_count_q <= texel_count_d;
      gcfg_q        <= gcfg_d;
    end
  end

  // OUTPUTS
  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o  = b_resp_q;
  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o  = r_data_q;
  assign s_axil_rresp_o  = r_resp_q;
  assign cfg_o           = cfg_q;
  assign gcfg_o          = gcfg_q;
  assign ctx_reset_o     = reset_q;

  always_comb begin
    for (int unsigned c = 0; c < NumContexts; c++) begin
      irq_o[c] = |(irq_status_q[c] & irq_enable_q[c]);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic aw_stall;
  logic w_stall;
  logic b_stall;
  logic ar_stall;
  logic r_stall;

  assign aw_stall = s_axil_awvalid_i && !s_axil_awready_o;
  assign w_stall  = s_axil_wvalid_i && !s_axil_wready_o;
  assign b_stall  = s_axil_bvalid_o && !s_axil_bready_i;
  assign ar_stall = s_axil_arvalid_i && !s_axil_arready_o;
  assign r_stall  = s_axil_rvalid_o && !s_axil_rready_i;
`endif

  `CHR_ASSERT(b_payload_stable, b_stall |=> s_axil_bvalid_o && $stable(s_axil_bresp_o))
  `CHR_ASSERT(r_data_stable, r_stall |=> s_axil_rvalid_o && $stable(s_axil_rdata_o))
  `CHR_ASSERT(r_resp_stable, r_stall |=> $stable(s_axil_rresp_o))
  `CHR_ASSERT(aw_held_by_master, aw_stall |=> s_axil_awvalid_i && $stable(s_axil_awaddr_i))
  `CHR_ASSERT(w_held_by_master, w_stall |=> s_axil_wvalid_i && $stable(s_axil_wdata_i))
  `CHR_ASSERT(w_strobe_held_by_master, w_stall |=> $stable(s_axil_wstrb_i))
  `CHR_ASSERT(ar_held_by_master, ar_stall |=> s_axil_arvalid_i && $stable(s_axil_araddr_i))
  `CHR_ASSERT(one_write_at_a_time, s_axil_bvalid_o |-> !s_axil_awready_o && !s_axil_wready_o)
  `CHR_ASSERT(one_read_at_a_time, s_axil_rvalid_o |-> !s_axil_arready_o)
  `CHR_ASSERT(write_refused_in_reset,
              write_fire && !wr_dec.global_page && reset_q[wr_dec.ctx] |-> wr_error)
  `CHR_ASSERT(write_answered_next, write_fire |=> s_axil_bvalid_o)
  `CHR_ASSERT(error_reads_zero,
              s_axil_rvalid_o && s_axil_rresp_o != RespOkay |-> s_axil_rdata_o == '0)
  for (genvar c = 0; c < NumContexts; c++) begin : g_cfg_check
    `CHR_ASSERT(weight_in_range, cfg_q[c].weight != '0)
    `CHR_ASSERT(ways_in_range, cfg_q[c].way_mask != '0)
    `CHR_ASSERT(miss_share_in_range,
                (cfg_q[c].miss_share != '0) && (cfg_q[c].miss_share <= MaxMissShare))
    `CHR_ASSERT(quad_quota_in_range,
                (cfg_q[c].quad_quota != '0) && (cfg_q[c].quad_quota <= MaxQuadQuota))
  end
  `CHR_ASSERT_KNOWN(aw_valid_known, s_axil_awvalid_i)
  `CHR_ASSERT_KNOWN(w_valid_known, s_axil_wvalid_i)
  `CHR_ASSERT_KNOWN(ar_valid_known, s_axil_arvalid_i)
  `CHR_ASSERT_KNOWN(b_ready_known, s_axil_bready_i)
  `CHR_ASSERT_KNOWN(r_ready_known, s_axil_rready_i)

endmodule
