// Memory port request path: client arbitration, window check and 4 KiB burst split.
module chr_mem_port_req
  import chr_pkg::*;
#(
    parameter  int unsigned NumClients  = 1,
    parameter  bit          IsWrite     = 1'b0,
    localparam int unsigned ClientWidth = (NumClients > 1) ? $clog2(NumClients) : 1
) (
    input  logic                                          clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input  logic                                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */  // only the windows are read here
    input  ctx_cfg_t   [NumContexts-1:0]                  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          active_i,
    input  logic       [ NumClients-1:0]                  req_valid_i,
    output logic       [ NumClients-1:0]                  req_ready_o,
    input  ctx_t       [ NumClients-1:0]                  req_ctx_i,
    input  addr_t      [ NumClients-1:0]                  req_addr_i,
    input  logic       [ NumClients-1:0][MemLenWidth-1:0] req_len_i,
    input  logic       [ NumClients-1:0][MemTagWidth-1:0] req_tag_i,
    output logic                                          accept_o,
    output ctx_t                                          accept_ctx_o,
    output logic                                          burst_valid_o,
    input  logic                                          burst_ready_i,
    output logic       [ClientWidth-1:0]                  burst_client_o,
    output ctx_t                                          burst_ctx_o,
    output logic       [MemTagWidth-1:0]                  burst_tag_o,
    output addr_t                                         burst_addr_o,
    output logic       [MemLenWidth-1:0]                  burst_len_o,
    output logic                                          burst_last_o,
    output logic                                          burst_internal_o,
    output fault_evt_t                                    fault_o
);

  `include "chr_assert.svh"

  localparam int unsigned BeatShift = $clog2(AxiBeatBytes);
  localparam int unsigned PageShift = 12;
  localparam int unsigned PageIdxWidth = PageShift - BeatShift;  // beat index in_window a page
  localparam int unsigned BeatAddrWidth = AddrWidth - BeatShift;
  localparam int unsigned CountWidth = MemLenWidth + 2;
  localparam logic [CountWidth-1:0] PageBeats = CountWidth'(1 << PageIdxWidth);

  // ARBITRATION
  logic [NumClients-1:0] grant;
  logic [ClientWidth-1:0] grant_idx;
  logic any_request;
  logic take;
  logic acc_ready;

  assign any_request = |req_valid_i;
  assign take = active_i && acc_ready && any_request;

  chr_rr_arb #(
      .N(NumClients)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_valid_i),
      .accept_i (take),
      .gnt_o    (grant),
      .gnt_idx_o(grant_idx)
  );

  assign req_ready_o = grant & {NumClients{active_i && acc_ready}};
  assign accept_o = take;
  assign accept_ctx_o = req_ctx_i[grant_idx];

  // ACCEPT STAGE
  logic acc_valid_d, acc_valid_q;
  logic [ClientWidth-1:0] acc_client_d, acc_client_q;
  ctx_t acc_ctx_d, acc_ctx_q;
  addr_t acc_addr_d, acc_addr_q;
  logic [MemLenWidth-1:0] acc_len_d, acc_len_q;
  logic [MemTagWidth-1:0] acc_tag_d, acc_tag_q;
  logic [BeatAddrWidth:0] acc_end_d, acc_end_q;  // last beat address with carry
  logic chk_ready;

  assign acc_ready   = !acc_valid_q || chk_ready;
  assign acc_valid_d = take ? 1'b1 : (chk_ready ? 1'b0 : acc_valid_q);

  always_comb begin
    acc_client_d = acc_client_q;
    acc_ctx_d = acc_ctx_q;
    acc_addr_d = acc_addr_q;
    acc_len_d = acc_len_q;
    acc_tag_d = acc_tag_q;
    acc_end_d = acc_end_q;
    if (take) begin
      acc_client_d = grant_idx;
      acc_ctx_d = req_ctx_i[grant_idx];
      acc_addr_d = req_addr_i[grant_idx];
      acc_len_d = req_len_i[grant_idx];
      acc_tag_d = req_tag_i[grant_idx];
      acc_end_d = {1'b0, req_addr_i[grant_idx][AddrWidth-1:BeatShift]} +
          (BeatAddrWidth + 1)'(req_len_i[grant_idx]);
    end
  end

  // WINDOW CHECK STAGE
  logic chk_valid_d, chk_valid_q;
  logic [ClientWidth-1:0] chk_client_q;
  ctx_t chk_ctx_q;
  addr_t chk_addr_q;
  logic [MemLenWidth-1:0] chk_len_q;
  logic [MemTagWidth-1:0] chk_tag_q;
  logic chk_ok_d, chk_ok_q;
  logic split_ready;
  logic [3:0] in_window;
  addr_t last_byte;
  window_t [3:0] windows;

  assign chk_ready = !chk_valid_q || split_ready;
  assign chk_valid_d = acc_valid_q ? 1'b1 : (split_ready ? 1'b0 : chk_valid_q);
  assign windows = cfg_i[acc_ctx_q].win;
  assign last_byte = {acc_end_q[BeatAddrWidth-1:0], {BeatShift{1'b1}}};

  always_comb begin
    for (int w = 0; w < 4; w++) begin
      in_window[w] = !acc_end_q[BeatAddrWidth] && (acc_addr_q >= windows[w].base) &&
          (last_byte <= windows[w].limit) && (IsWrite ? windows[w].wr : windows[w].rd);
    end
  end

  assign chk_ok_d = |in_window;

  // SPLIT STAGE
  logic split_valid_d, split_valid_q;
  logic [ClientWidth-1:0] split_client_d, split_client_q;
  ctx_t split_ctx_d, split_ctx_q;
  addr_t split_addr_d, split_addr_q;
  logic [MemLenWidth-1:0] split_left_d, split_left_q;  // beats left minus one
  logic [MemTagWidth-1:0] split_tag_d, split_tag_q;
  logic split_internal_d, split_internal_q;
  logic [CountWidth-1:0] page_left;
  logic fits;
  logic burst_done;
  logic chk_move;

  assign page_left = PageBeats - CountWidth'(split_addr_q[PageShift-1:BeatShift]);
  assign fits = split_internal_q || (CountWidth'(split_left_q) < page_left);
  assign burst_done = split_valid_q && burst_ready_i;
  assign split_ready = !split_valid_q || (burst_ready_i && fits);
  assign chk_move = chk_valid_q && split_ready;

  assign burst_valid_o = split_valid_q;
  assign burst_client_o = split_client_q;
  assign burst_ctx_o = split_ctx_q;
  assign burst_tag_o = split_tag_q;
  assign burst_addr_o = split_addr_q;
  assign burst_len_o = fits ? split_left_q : MemLenWidth'(page_left - 1'b1);
  assign burst_last_o = fits;
  assign burst_internal_o = split_internal_q;

  always_comb begin
    split_valid_d = split_valid_q;
    split_client_d = split_client_q;
    split_ctx_d = split_ctx_q;
    split_addr_d = split_addr_q;
    split_left_d = split_left_q;
    split_tag_d = split_tag_q;
    split_internal_d = split_internal_q;
    if (burst_done) begin
      if (fits) begin
        split_valid_d = 1'b0;
      end else begin
        split_addr_d = {split_addr_q[AddrWidth-1:PageShift] + 1'b1, {PageShift{1'b0}}};
        split_left_d = MemLenWidth'(CountWidth'(split_left_q) - page_left);
      end
    end
    if (chk_move) begin
      split_valid_d = 1'b1;
      split_client_d = chk_client_q;
      split_ctx_d = chk_ctx_q;
      split_addr_d = chk_addr_q;
      split_left_d = chk_len_q;
      split_tag_d = chk_tag_q;
      split_internal_d = !chk_ok_q;
    end
  end

  // WINDOW FAULT
  fault_evt_t fault_d, fault_q;

  always_comb begin
    fault_d = '0;
    if (chk_move && !chk_ok_q) begin
      fault_d.valid = 1'b1;
      fault_d.ctx   = chk_ctx_q;
      fault_d.cause = IsWrite ? FAULT_WIN_WRITE : FAULT_WIN_READ;
      fault_d.addr  = chk_addr_q;
    end
  end

  assign fault_o = fault_q;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
      chk_valid_q <= 1'b0;
      split_valid_q <= 1'b0;
      fault_q <= '0;
    end else begin
      acc_valid_q <= acc_valid_d;
      chk_valid_q <= chk_valid_d;
      split_valid_q <= split_valid_d;
      fault_q <= fault_d;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    acc_client_q <= acc_client_d;
    acc_ctx_q <= acc_ctx_d;
    acc_addr_q <= acc_addr_d;
    acc_len_q <= acc_len_d;
    acc_tag_q <= acc_tag_d;
    acc_end_q <= acc_end_d;
    if (chk_ready) begin
      chk_client_q <= acc_client_q;
      chk_ctx_q <= acc_ctx_q;
      chk_addr_q <= acc_addr_q;
      chk_len_q <= acc_len_q;
      chk_tag_q <= acc_tag_q;
      chk_ok_q <= chk_ok_d;
    end
    split_client_q <= split_client_d;
    split_ctx_q <= split_ctx_d;
    split_addr_q <= split_addr_d;
    split_left_q <= split_left_d;
    split_tag_q <= split_tag_d;
    split_internal_q <= split_internal_d;
  end

  // ASSERTIONS
  `CHR_ASSERT(request_aligned,
              req_valid_i[grant_idx] && take |-> (req_addr_i[grant_idx][BeatShift-1:0] == '0))
  for (genvar k = 0; k < NumClients; k++) begin : g_client_check
    `CHR_ASSERT(request_stable,
                req_valid_i[k] && !req_ready_o[k] |=> req_valid_i[k] && $stable(
                    {req_ctx_i[k], req_addr_i[k], req_len_i[k], req_tag_i[k]}
                ))
  end
  `CHR_ASSERT(burst_stable,
              burst_valid_o && !burst_ready_i |=> burst_valid_o && $stable
              ({burst_ctx_o, burst_addr_o, burst_len_o, burst_last_o, burst_internal_o}))
  `CHR_ASSERT(
      burst_in_page,
      burst_valid_o && !burst_internal_o |-> (CountWidth'(burst_addr_o[PageShift-1:BeatShift]) + CountWidth'(burst_len_o)) < PageBeats)
  `CHR_ASSERT_KNOWN(burst_valid_known, burst_valid_o)
  `CHR_ASSERT_KNOWN(request_valid_known, req_valid_i)

endmodule
