// AXI4-Lite master driver for the register slave.
module chr_axil_drv
  import chr_pkg::*;
  import chr_tb_pkg::*;
#(
  parameter int unsigned Salt = 32'h0A11_4C44
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  output logic                        awvalid_o,
  input  logic                        awready_i,
  output logic [RegAddrWidth-1:0]     awaddr_o,
  output logic [2:0]                  awprot_o,
  output logic                        wvalid_o,
  input  logic                        wready_i,
  output logic [RegDataWidth-1:0]     wdata_o,
  output logic [RegDataWidth/8-1:0]   wstrb_o,
  input  logic                        bvalid_i,
  output logic                        bready_o,
  input  logic [1:0]                  bresp_i,
  output logic                        arvalid_o,
  input  logic                        arready_i,
  output logic [RegAddrWidth-1:0]     araddr_o,
  output logic [2:0]                  arprot_o,
  input  logic                        rvalid_i,
  output logic                        rready_o,
  input  logic [RegDataWidth-1:0]     rdata_i,
  input  logic [1:0]                  rresp_i
);

`include "chr_assert.svh"

  // The driver keeps its queues in variables updated in place at the clock edge, and its
  // tasks take 32-bit addresses of which the register space uses 12 bits.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  typedef logic [RegAddrWidth-1:0] reg_addr_t;
  typedef logic [RegDataWidth-1:0] reg_data_t;

  typedef enum int unsigned {
    ORDER_RANDOM = 0,  // address and data delays drawn independently
    ORDER_AW_FIRST = 1,
    ORDER_W_FIRST = 2,
    ORDER_TOGETHER = 3
  } aw_w_order_e;

  typedef struct {
    reg_addr_t                addr;
    reg_data_t                data;
    logic [RegDataWidth/8-1:0] strb;
    longint unsigned          seq;
    bit                       aw_done;
    bit                       w_done;
  } write_t;

  typedef struct {
    reg_addr_t       addr;
    longint unsigned seq;
  } read_t;

  // CONFIGURATION
  /* verilator lint_off PROCASSINIT */  // defaults set at declaration, changed by test tasks
  int unsigned delay_max = 3;          // clocks before a channel offers its next transfer
  aw_w_order_e order = ORDER_RANDOM;
  int unsigned b_ready_percent = 70;
  int unsigned r_ready_percent = 70;
  int unsigned max_writes = 2;         // writes issued and not yet answered
  int unsigned max_reads = 2;
  bit          trace = 1'b0;
  rng_t        rng_q = 64'h2545_F491_4F6C_DD1D ^ {32'h0, Salt};
  // Set by the testbench for the clock edge that releases the reset, so that a queued access
  // is offered in the first cycle after reset.
  bit          releasing = 1'b0;
  /* verilator lint_on PROCASSINIT */

  // STATE
  write_t          wr_issue_q[$];  // accepted by the tasks, not yet fully sent
  write_t          wr_wait_q[$];   // address and data sent or under way, awaiting B
  read_t           rd_issue_q[$];
  read_t           rd_wait_q[$];
  int              wr_result [longint unsigned];
  reg_data_t       rd_data_result [longint unsigned];
  int              rd_result [longint unsigned];
  longint unsigned seq_count;
  int unsigned     aw_delay;
  int unsigned     w_delay;
  int unsigned     ar_delay;
  bit              aw_armed;
  bit              w_armed;
  bit              ar_armed;
  logic [2:0]      aw_prot;        // random, the slave ignores it
  logic [2:0]      ar_prot;
  int unsigned     aw_index;       // next write in wr_wait_q whose address is to be sent
  int unsigned     w_index;
  int unsigned     protocol_errors;
  int unsigned     aborted;

  // CONFIGURATION TASKS
  task automatic reseed(input int unsigned seed);
    rng_q = rng_seed(seed, Salt);
  endtask

  task automatic set_timing(input int unsigned max_delay, input int unsigned channel_order,
                            input int unsigned b_percent, input int unsigned r_percent);
    delay_max = max_delay;
    order = aw_w_order_e'(channel_order);
    b_ready_percent = b_percent;
    r_ready_percent = r_percent;
  endtask

  task automatic set_in_flight(input int unsigned writes, input int unsigned reads);
    max_writes = (writes == 0) ? 1 : writes;
    max_reads = (reads == 0) ? 1 : reads;
  endtask

  // Zero delays and always-ready responses.
  task automatic set_fast();
    set_timing(0, ORDER_TOGETHER, 100, 100);
  endtask

  // ACCESS TASKS
  // resp is the AXI response, or RespAborted when a hardware reset cut the access short.
  task automatic reg_write(input logic [31:0] addr, input logic [31:0] data,
                           input logic [3:0] strb, output int resp);
    write_t item;
    longint unsigned seq;
    seq = seq_count++;
    item.addr = reg_addr_t'(addr);
    item.data = data;
    item.strb = strb;
    item.seq = seq;
    item.aw_done = 1'b0;
    item.w_done = 1'b0;
    wr_issue_q.push_back(item);
    while (!wr_result.exists(seq)) @(posedge clk_i);
    resp = wr_result[seq];
    wr_result.delete(seq);
  endtask

  task automatic reg_read(input logic [31:0] addr, output logic [31:0] data, output int resp);
    read_t item;
    longint unsigned seq;
    seq = seq_count++;
    item.addr = reg_addr_t'(addr);
    item.seq = seq;
    rd_issue_q.push_back(item);
    while (!rd_result.exists(seq)) @(posedge clk_i);
    resp = rd_result[seq];
    data = rd_data_result[seq];
    rd_result.delete(seq);
    rd_data_result.delete(seq);
  endtask

  function automatic bit idle();
    return wr_issue_q.size() == 0 && wr_wait_q.size() == 0 && rd_issue_q.size() == 0 &&
        rd_wait_q.size() == 0;
  endfunction

  function automatic void protocol_error(input string text);
    protocol_errors++;
    $error("%m: %s", text);
  endfunction

  function automatic int unsigned draw_delay(input bit data_channel);
    int unsigned delay;
    delay = rng_range(rng_q, 0, delay_max);
    case (order)
      ORDER_AW_FIRST: delay = data_channel ? delay + 1 : 0;
      ORDER_W_FIRST: delay = data_channel ? 0 : delay + 1;
      ORDER_TOGETHER: delay = 0;
      default: ;
    endcase
    return delay;
  endfunction

  // CHANNELS
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni && !releasing) begin
      awvalid_o <= 1'b0;
      awaddr_o <= '0;
      awprot_o <= '0;
      wvalid_o <= 1'b0;
      wdata_o <= '0;
      wstrb_o <= '0;
      bready_o <= 1'b0;
      arvalid_o <= 1'b0;
      araddr_o <= '0;
      arprot_o <= '0;
      rready_o <= 1'b0;
      foreach (wr_wait_q[i]) begin
        wr_result[wr_wait_q[i].seq] = RespAborted;
        aborted++;
      end
      foreach (rd_wait_q[i]) begin
        rd_result[rd_wait_q[i].seq] = RespAborted;
        rd_data_result[rd_wait_q[i].seq] = '0;
        aborted++;
      end
      wr_wait_q.delete();
      rd_wait_q.delete();
      aw_armed = 1'b0;
      w_armed = 1'b0;
      ar_armed = 1'b0;
      aw_index = 0;
      w_index = 0;
    end else begin
      write_t item;

      // Write response, checked before this edge's address and data handshakes
      if (bvalid_i) begin
        if (wr_wait_q.size() == 0 || !wr_wait_q[0].aw_done || !wr_wait_q[0].w_done) begin
          protocol_error("write response before its address and data were accepted");
        end
      end
      if (bvalid_i && bready_o && wr_wait_q.size() != 0) begin
        item = wr_wait_q.pop_front();
        wr_result[item.seq] = int'(bresp_i);
        if (aw_index > 0) aw_index--;
        if (w_index > 0) w_index--;
        if (trace) begin
          $display("[%0t] %m write %03h = %08h strb %h: %s", $time, item.addr, item.data,
                   item.strb, resp_name(int'(bresp_i)));
        end
      end

      // Read data
      if (rvalid_i) begin
        if (rd_wait_q.size() == 0 || ar_armed && rd_wait_q.size() == 1) begin
          protocol_error("read data before its address was accepted");
        end
      end
      if (rvalid_i && rready_o && rd_wait_q.size() != 0) begin
        read_t done;
        done = rd_wait_q.pop_front();
        rd_result[done.seq] = int'(rresp_i);
        rd_data_result[done.seq] = rdata_i;
        if (trace) begin
          $display("[%0t] %m read %03h = %08h: %s", $time, done.addr, rdata_i,
                   resp_name(int'(rresp_i)));
        end
      end

      // Address and data handshakes
      if (awvalid_o && awready_i) begin
        wr_wait_q[aw_index].aw_done = 1'b1;
        aw_index++;
        aw_armed = 1'b0;
      end
      if (wvalid_o && wready_i) begin
        wr_wait_q[w_index].w_done = 1'b1;
        w_index++;
        w_armed = 1'b0;
      end
      if (arvalid_o && arready_i) ar_armed = 1'b0;

      // Issue
      if (wr_issue_q.size() != 0 && wr_wait_q.size() < max_writes) begin
        wr_wait_q.push_back(wr_issue_q.pop_front());
      end
      if (!aw_armed && aw_index < wr_wait_q.size()) begin
        aw_armed = 1'b1;
        aw_delay = draw_delay(1'b0);
        aw_prot = 3'(rng_next(rng_q));
      end
      if (!w_armed && w_index < wr_wait_q.size()) begin
        w_armed = 1'b1;
        w_delay = draw_delay(1'b1);
      end
      if (!ar_armed && rd_issue_q.size() != 0 && rd_wait_q.size() < max_reads) begin
        rd_wait_q.push_back(rd_issue_q.pop_front());
        ar_armed = 1'b1;
        ar_delay = rng_range(rng_q, 0, delay_max);
        ar_prot = 3'(rng_next(rng_q));
        if (order == ORDER_TOGETHER) ar_delay = 0;
      end

      awvalid_o <= 1'b0;
      if (aw_armed) begin
        if (aw_delay == 0) begin
          awvalid_o <= 1'b1;
          awaddr_o <= wr_wait_q[aw_index].addr;
          awprot_o <= aw_prot;
        end else begin
          aw_delay--;
        end
      end
      wvalid_o <= 1'b0;
      if (w_armed) begin
        if (w_delay == 0) begin
          wvalid_o <= 1'b1;
          wdata_o <= wr_wait_q[w_index].data;
          wstrb_o <= wr_wait_q[w_index].strb;
        end else begin
          w_delay--;
        end
      end
      arvalid_o <= 1'b0;
      if (ar_armed) begin
        if (ar_delay == 0) begin
          arvalid_o <= 1'b1;
          araddr_o <= rd_wait_q[rd_wait_q.size()-1].addr;
          arprot_o <= ar_prot;
        end else begin
          ar_delay--;
        end
      end
      bready_o <= rng_percent(rng_q, b_ready_percent);
      rready_o <= rng_percent(rng_q, r_ready_percent);
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

  // SLAVE PROTOCOL
  `CHR_ASSERT(b_stable, bvalid_i && !bready_o |=> bvalid_i && $stable(bresp_i))
  `CHR_ASSERT(r_stable, rvalid_i && !rready_o |=> rvalid_i && $stable({rdata_i, rresp_i}))
  `CHR_ASSERT_KNOWN(aw_ready_known, awready_i)
  `CHR_ASSERT_KNOWN(w_ready_known, wready_i)
  `CHR_ASSERT_KNOWN(ar_ready_known, arready_i)
  `CHR_ASSERT_KNOWN(b_valid_known, bvalid_i)
  `CHR_ASSERT_KNOWN(r_valid_known, rvalid_i)
  `CHR_ASSERT(b_payload_known, bvalid_i |-> !$isunknown(bresp_i))
  `CHR_ASSERT(r_payload_known, rvalid_i |-> !$isunknown({rdata_i, rresp_i}))

endmodule
