package chr_reg_model_pkg;

  import chr_pkg::*;
  import chr_tb_pkg::*;

  // The map names every register and field for the tests, and the decoders return more than
  // each caller needs.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */

  typedef enum int unsigned {
    ACC_RW,
    ACC_RO,
    ACC_W1C
  } access_e;

  typedef struct {
    string       name;
    logic [11:0] offset;
    logic [31:0] mask;      // implemented bits
    logic [31:0] reset;
    access_e     access;
    logic [31:0] changing;  // bits that the block changes by itself
  } reg_desc_t;

  // CONTEXT PAGE
  localparam logic [11:0] RING_BASE = 12'h000;
  localparam logic [11:0] RING_SIZE = 12'h004;
  localparam logic [11:0] RING_HEAD = 12'h008;
  localparam logic [11:0] RING_TAIL = 12'h00C;
  localparam logic [11:0] CTRL = 12'h010;
  localparam logic [11:0] WEIGHT = 12'h014;
  localparam logic [11:0] PRIO_BURST = 12'h018;
  localparam logic [11:0] WIN_BASE0 = 12'h020;  // window w at +0x10w
  localparam logic [11:0] WIN_LIMIT0 = 12'h024;
  localparam logic [11:0] WIN_PERM0 = 12'h028;
  localparam logic [11:0] REG_RATE = 12'h060;
  localparam logic [11:0] REG_BURST = 12'h064;
  localparam logic [11:0] TEX_WAYS = 12'h068;
  localparam logic [11:0] MISS_SHARE = 12'h06C;
  localparam logic [11:0] QUAD_QUOTA = 12'h070;
  localparam logic [11:0] SAVE_BASE = 12'h074;
  localparam logic [11:0] SAVE_SIZE = 12'h078;
  localparam logic [11:0] IRQ_STATUS = 12'h080;
  localparam logic [11:0] IRQ_ENABLE = 12'h084;
  localparam logic [11:0] FAULT_CAUSE = 12'h088;
  localparam logic [11:0] FAULT_ADDR = 12'h08C;
  localparam logic [11:0] TILE_COUNT = 12'h090;
  localparam logic [11:0] QUAD_COUNT = 12'h094;
  localparam logic [11:0] TEXEL_COUNT = 12'h098;

  // GLOBAL PAGE
  localparam logic [11:0] GLOBAL_PAGE = 12'hF00;
  localparam logic [11:0] ID = 12'hF00;
  localparam logic [11:0] BUILD = 12'hF04;
  localparam logic [11:0] GCTRL = 12'hF08;
  localparam logic [11:0] IRQ_SUMMARY = 12'hF0C;

  // FIELDS
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlPriority = 1;
  localparam int unsigned CtrlReset = 2;
  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqFault = 1;
  localparam int unsigned PermRead = 0;
  localparam int unsigned PermWrite = 1;

  localparam logic [31:0] IdValue = 32'h4348_5242;
  localparam logic [31:0] BuildValue = 32'(NumLanes) | (32'(NumTexUnits) << 4) |
      (32'(NumContexts) << 8) | (32'(MaxAniso) << 12) | (32'(AxiBeatBytes) << 20);

  localparam int unsigned CtxWords = 64;  // 32-bit words in a page

  // ADDRESSES
  function automatic logic [11:0] ctx_reg(input int unsigned ctx, input logic [11:0] offset);
    return 12'(12'h100 * ctx) + offset;
  endfunction

  function automatic logic [11:0] win_reg(input int unsigned ctx, input int unsigned window,
                                          input logic [11:0] offset0);
    return ctx_reg(ctx, offset0 + 12'(12'h10 * window));
  endfunction

  // Describes the register at a page offset; returns 0 when none is there.
  function automatic bit ctx_desc(input logic [11:0] offset, output reg_desc_t desc);
    /* verilator no_inline_task */  // pure, called from many places
    desc.changing = '0;
    desc.access = ACC_RW;
    desc.reset = '0;
    case (offset)
      RING_BASE: begin desc.name = "RING_BASE"; desc.mask = 32'hFFFF_FFC0; end
      RING_SIZE: begin desc.name = "RING_SIZE"; desc.mask = 32'h0000_001F; end
      RING_HEAD: begin desc.name = "RING_HEAD"; desc.mask = 32'h0000_FFFF; end
      RING_TAIL: begin
        desc.name = "RING_TAIL";
        desc.mask = 32'h0000_FFFF;
        desc.access = ACC_RO;
        desc.changing = desc.mask;
      end
      CTRL: begin desc.name = "CTRL"; desc.mask = 32'h0000_0007; desc.changing = 32'h4; end
      WEIGHT: begin desc.name = "WEIGHT"; desc.mask = 32'h0000_000F; desc.reset = 32'd1; end
      PRIO_BURST: begin desc.name = "PRIO_BURST"; desc.mask = 32'h0000_FFFF; end
      12'h020, 12'h030, 12'h040, 12'h050: begin
        desc.name = $sformatf("WIN_BASE%0d", (offset - 12'h020) >> 4);
        desc.mask = 32'hFFFF_FFFF;
      end
      12'h024, 12'h034, 12'h044, 12'h054: begin
        desc.name = $sformatf("WIN_LIMIT%0d", (offset - 12'h024) >> 4);
        desc.mask = 32'hFFFF_FFFF;
      end
      12'h028, 12'h038, 12'h048, 12'h058: begin
        desc.name = $sformatf("WIN_PERM%0d", (offset - 12'h028) >> 4);
        desc.mask = 32'h0000_0003;
      end
      REG_RATE: begin desc.name = "REG_RATE"; desc.mask = 32'h0000_FFFF; end
      REG_BURST: begin desc.name = "REG_BURST"; desc.mask = 32'h0000_FFFF; end
      TEX_WAYS: begin desc.name = "TEX_WAYS"; desc.mask = 32'h0000_00FF; desc.reset = 32'hFF; end
      MISS_SHARE: begin
        desc.name = "MISS_SHARE";
        desc.mask = 32'h0000_007F;
        desc.reset = 32'd64;
      end
      QUAD_QUOTA: begin
        desc.name = "QUAD_QUOTA";
        desc.mask = 32'h0000_01FF;
        desc.reset = 32'd256;
      end
      SAVE_BASE: begin desc.name = "SAVE_BASE"; desc.mask = 32'hFFFF_FFC0; end
      SAVE_SIZE: begin desc.name = "SAVE_SIZE"; desc.mask = 32'hFFFF_FFC0; end
      IRQ_STATUS: begin
        desc.name = "IRQ_STATUS";
        desc.mask = 32'h0000_0003;
        desc.access = ACC_W1C;
        desc.changing = desc.mask;
      end
      IRQ_ENABLE: begin desc.name = "IRQ_ENABLE"; desc.mask = 32'h0000_0003; end
      FAULT_CAUSE, FAULT_ADDR, TILE_COUNT, QUAD_COUNT, TEXEL_COUNT: begin
        case (offset)
          FAULT_CAUSE: begin desc.name = "FAULT_CAUSE"; desc.mask = 32'h0000_000F; end
          FAULT_ADDR: begin desc.name = "FAULT_ADDR"; desc.mask = 32'hFFFF_FFFF; end
          TILE_COUNT: begin desc.name = "TILE_COUNT"; desc.mask = 32'hFFFF_FFFF; end
          QUAD_COUNT: begin desc.name = "QUAD_COUNT"; desc.mask = 32'hFFFF_FFFF; end
          default: begin desc.name = "TEXEL_COUNT"; desc.mask = 32'hFFFF_FFFF; end
        endcase
        desc.access = ACC_RO;
        desc.changing = desc.mask;
      end
      default: begin
        desc.name = "";
        desc.mask = '0;
        return 1'b0;
      end
    endcase
    desc.offset = offset;
    return 1'b1;
  endfunction

  function automatic bit global_desc(input logic [11:0] addr, output reg_desc_t desc);
    /* verilator no_inline_task */  // pure, called from many places
    desc.changing = '0;
    desc.access = ACC_RO;
    desc.reset = '0;
    desc.mask = 32'hFFFF_FFFF;
    case (addr)
      ID: begin desc.name = "ID"; desc.reset = IdValue; end
      BUILD: begin desc.name = "BUILD"; desc.reset = BuildValue; end
      GCTRL: begin desc.name = "GCTRL"; desc.mask = 32'h1; desc.access = ACC_RW; end
      IRQ_SUMMARY: begin
        desc.name = "IRQ_SUMMARY";
        desc.mask = 32'((1 << NumContexts) - 1);
        desc.changing = desc.mask;
      end
      default: begin
        desc.name = "";
        desc.mask = '0;
        return 1'b0;
      end
    endcase
    desc.offset = addr;
    return 1'b1;
  endfunction

  // Decodes a register address: ctx is -1 for the global page. Returns 0 for an address that
  // names no register (misaligned, a hole, or the page of an absent context).
  function automatic bit decode(input logic [11:0] addr, output reg_desc_t desc, output int ctx);
    /* verilator no_inline_task */  // pure, called from many places
    ctx = -1;
    if (addr[1:0] != 2'b00) begin
      void'(ctx_desc(12'hFFF, desc));
      return 1'b0;
    end
    if (addr[11:8] == 4'hF) return global_desc(addr, desc);
    if (int'(addr[11:8]) >= NumContexts) begin
      void'(ctx_desc(12'hFFF, desc));
      return 1'b0;
    end
    ctx = int'(addr[11:8]);
    return ctx_desc({4'h0, addr[7:0]}, desc);
  endfunction

  function automatic string reg_name(input logic [11:0] addr);
    /* verilator no_inline_task */  // pure, called from many places
    reg_desc_t desc;
    int ctx;
    if (!decode(addr, desc, ctx)) return $sformatf("unmapped 0x%03h", addr);
    if (ctx < 0) return desc.name;
    return $sformatf("ctx%0d.%s", ctx, desc.name);
  endfunction

  // MIRROR
  logic [31:0] ctx_mirror [NumContexts][CtxWords];
  logic [31:0] gctrl_mirror;
  bit          in_reset [NumContexts];

  function automatic void reset_mirror();
    reg_desc_t desc;
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      in_reset[ctx] = 1'b0;
      for (int word = 0; word < CtxWords; word++) begin
        if (ctx_desc(12'(4 * word), desc)) ctx_mirror[ctx][word] = desc.reset;
        else ctx_mirror[ctx][word] = '0;
      end
    end
    gctrl_mirror = '0;
  endfunction

  function automatic logic [31:0] mirror_value(input int unsigned ctx, input logic [11:0] offset);
    return ctx_mirror[ctx][offset[7:2]];
  endfunction

  // Marks the start of a context reset that the test knows about.
  function automatic void begin_ctx_reset(input int unsigned ctx);
    in_reset[ctx] = 1'b1;
  endfunction

  // Applies what a completed context reset clears.
  function automatic void complete_ctx_reset(input int unsigned ctx);
    in_reset[ctx] = 1'b0;
    ctx_mirror[ctx][RING_HEAD[7:2]] = '0;
    ctx_mirror[ctx][RING_TAIL[7:2]] = '0;
    ctx_mirror[ctx][CTRL[7:2]][CtrlEnable] = 1'b0;
    ctx_mirror[ctx][CTRL[7:2]][CtrlReset] = 1'b0;
    ctx_mirror[ctx][IRQ_STATUS[7:2]] = '0;
    ctx_mirror[ctx][FAULT_CAUSE[7:2]] = '0;
    ctx_mirror[ctx][FAULT_ADDR[7:2]] = '0;
    ctx_mirror[ctx][TILE_COUNT[7:2]] = '0;
    ctx_mirror[ctx][QUAD_COUNT[7:2]] = '0;
    ctx_mirror[ctx][TEXEL_COUNT[7:2]] = '0;
  endfunction

  // Tells whether a field value is out of the register's range.
  function automatic bit out_of_range(input int unsigned ctx, input logic [11:0] offset,
                                      input logic [31:0] data);
    logic [31:0] entries;
    case (offset)
      RING_SIZE: return data[4:0] > 5'd16;
      RING_HEAD: begin
        entries = 32'd1 << ctx_mirror[ctx][RING_SIZE[7:2]][4:0];
        return 32'(data[15:0]) >= entries;
      end
      WEIGHT: return data[3:0] == 4'd0;
      TEX_WAYS: return data[7:0] == 8'd0;
      MISS_SHARE: return data[6:0] == 7'd0 || data[6:0] > 7'd64;
      QUAD_QUOTA: return data[8:0] == 9'd0 || data[8:0] > 9'd256;
      default: return 1'b0;
    endcase
  endfunction

  // Predicts a write's response and applies it to the mirror.
  function automatic int predict_write(input logic [11:0] addr, input logic [31:0] data,
                                       input logic [3:0] strb);
    reg_desc_t desc;
    int ctx;
    logic [5:0] word;
    if (!decode(addr, desc, ctx)) return RespSlvErr;
    if (strb != 4'hF) return RespSlvErr;
    if (desc.access == ACC_RO) return RespSlvErr;
    if (ctx < 0) begin
      gctrl_mirror = data & desc.mask;
      return RespOkay;
    end
    if (in_reset[ctx]) return RespSlvErr;
    if (out_of_range(ctx, desc.offset, data)) return RespSlvErr;
    word = desc.offset[7:2];
    case (desc.access)
      ACC_W1C: ctx_mirror[ctx][word] = ctx_mirror[ctx][word] & ~(data & desc.mask);
      default: begin
        if (desc.offset == CTRL) begin
          ctx_mirror[ctx][word][CtrlEnable] = data[CtrlEnable];
          ctx_mirror[ctx][word][CtrlPriority] = data[CtrlPriority];
          if (data[CtrlReset]) begin
            ctx_mirror[ctx][word][CtrlReset] = 1'b1;
            in_reset[ctx] = 1'b1;
          end
        end else begin
          ctx_mirror[ctx][word] = data & desc.mask;
        end
      end
    endcase
    return RespOkay;
  endfunction

  // Predicts a read: the response, the expected data and the bits that cannot be predicted.
  function automatic int predict_read(input logic [11:0] addr, output logic [31:0] data,
                                      output logic [31:0] unknown);
    reg_desc_t desc;
    int ctx;
    data = '0;
    unknown = '0;
    if (!decode(addr, desc, ctx)) return RespSlvErr;
    unknown = desc.changing;
    if (ctx < 0) begin
      if (addr == GCTRL) data = gctrl_mirror;
      else data = desc.reset;
      data = data & ~unknown;
      return RespOkay;
    end
    data = ctx_mirror[ctx][desc.offset[7:2]] & desc.mask;
    if (desc.offset == CTRL && in_reset[ctx]) begin
      // ENABLE is cleared at some point during the reset.
      unknown[CtrlEnable] = 1'b1;
      data[CtrlReset] = 1'b1;
      unknown[CtrlReset] = 1'b0;
    end
    data = data & ~unknown;
    return RespOkay;
  endfunction

  // Compares a read with the prediction, giving a message when they differ.
  function automatic bit check_read(input logic [11:0] addr, input logic [31:0] data,
                                    input int resp, output string message);
    logic [31:0] expected;
    logic [31:0] unknown;
    int expected_resp;
    expected_resp = predict_read(addr, expected, unknown);
    message = "";
    if (resp != expected_resp) begin
      message = $sformatf("read of %s: response %0d, expected %0d", reg_name(addr), resp,
                          expected_resp);
      return 1'b0;
    end
    if ((data & ~unknown) !== expected) begin
      message = $sformatf("read of %s: 0x%08h, expected 0x%08h (unknown bits 0x%08h)",
                          reg_name(addr), data, expected, unknown);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Every register address of the map, for sweeps.
  function automatic void all_addresses(output logic [11:0] addrs[$]);
    /* verilator no_inline_task */  // pure, called from many places
    reg_desc_t desc;
    int ctx;
    addrs.delete();
    for (int addr = 0; addr < 4096; addr += 4) begin
      if (decode(12'(addr), desc, ctx)) addrs.push_back(12'(addr));
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

endpackage
