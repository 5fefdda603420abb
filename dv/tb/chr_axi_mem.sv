// AXI4 slave memory model with random timing, reordering and error injection.
module chr_axi_mem
  import chr_pkg::*;
  import chr_tb_pkg::*;
#(
  parameter int unsigned Salt = 32'h0A11_4D45
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // WRITE ADDRESS
  input  logic                          awvalid_i,
  output logic                          awready_o,
  input  logic [AxiIdWidth-1:0]         awid_i,
  input  logic [AddrWidth-1:0]          awaddr_i,
  input  logic [7:0]                    awlen_i,
  input  logic [2:0]                    awsize_i,
  input  logic [1:0]                    awburst_i,
  input  logic [3:0]                    awcache_i,
  input  logic [2:0]                    awprot_i,

  // WRITE DATA
  input  logic                          wvalid_i,
  output logic                          wready_o,
  input  logic [AxiDataWidth-1:0]       wdata_i,
  input  logic [AxiStrbWidth-1:0]       wstrb_i,
  input  logic                          wlast_i,

  // WRITE RESPONSE
  output logic                          bvalid_o,
  input  logic                          bready_i,
  output logic [AxiIdWidth-1:0]         bid_o,
  output logic [1:0]                    bresp_o,

  // READ ADDRESS
  input  logic                          arvalid_i,
  output logic                          arready_o,
  input  logic [AxiIdWidth-1:0]         arid_i,
  input  logic [AddrWidth-1:0]          araddr_i,
  input  logic [7:0]                    arlen_i,
  input  logic [2:0]                    arsize_i,
  input  logic [1:0]                    arburst_i,
  input  logic [3:0]                    arcache_i,
  input  logic [2:0]                    arprot_i,

  // READ DATA
  output logic                          rvalid_o,
  input  logic                          rready_i,
  output logic [AxiIdWidth-1:0]         rid_o,
  output logic [AxiDataWidth-1:0]       rdata_o,
  output logic [1:0]                    rresp_o,
  output logic                          rlast_o
);

`include "chr_assert.svh"

  // The model keeps its queues and image in variables updated in place at the clock edge,
  // and takes integer IDs of which only the low bits matter.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned NumIds = 1 << AxiIdWidth;
  localparam int unsigned LineIndexWidth = AddrWidth - $clog2(LineBytes);
  localparam logic [2:0] FullSize = 3'($clog2(AxiBeatBytes));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheExpected = 4'b0011;

  typedef logic [LineIndexWidth-1:0] line_index_t;
  typedef logic [AxiIdWidth-1:0] id_t;

  typedef struct {
    id_t             id;
    addr_t           addr;
    int unsigned     len;     // beats minus one
    logic [1:0]      resp;
    longint unsigned due;     // first cycle at which it may respond
    longint unsigned serial;  // write bursts: index of its data in wbeat_data_q
    bit              held;    // response kept until release_write_responses
  } burst_t;

  typedef struct {
    bit              write;
    id_t             id;
    addr_t           addr;
    int unsigned     len;
    logic [1:0]      resp;
    longint unsigned cycle;
  } log_entry_t;

  typedef struct {
    addr_t      base;
    addr_t      limit;
    bit         on_read;
    bit         on_write;
    logic [1:0] resp;
  } error_range_t;

  typedef struct {
    int              id;      // -1 for every ID
    addr_t           base;
    addr_t           limit;
    longint unsigned clocks;  // 0: until released
  } write_hold_t;

  // CONFIGURATION
  // Defaults are the random mode. Tests change them through the tasks below.
  /* verilator lint_off PROCASSINIT */  // defaults set at declaration, changed by test tasks
  int unsigned rd_latency_min = 1;
  int unsigned rd_latency_max = 400;
  int unsigned wr_latency_min = 1;
  int unsigned wr_latency_max = 400;
  int unsigned aw_stall_percent = 20;   // cycles with awready low
  int unsigned w_stall_percent = 20;
  int unsigned ar_stall_percent = 20;
  bit          w_hold_mid = 1'b0;       // wready low once a burst has a beat and no last
  int unsigned r_gap_percent = 20;      // cycles without a read beat offered
  int unsigned b_gap_percent = 20;
  int unsigned max_reads = 0;           // bursts outstanding before arready drops, 0 unlimited
  int unsigned max_writes = 0;
  bit          reorder = 1'b1;          // pick among ready IDs at random, else the oldest
  bit          interleave = 1'b1;       // read beats of different IDs may interleave
  int unsigned rd_error_permille = 0;
  int unsigned wr_error_permille = 0;
  logic [1:0]  random_error_resp = 2'(RespSlvErr);
  bit          log_enable = 1'b1;
  bit          trace = 1'b0;
  byte_t       fill_byte = 8'h00;       // value of bytes never written
  bit          window_check = 1'b0;
  rng_t        rng_q = 64'h0123_4567_89AB_CDEF ^ {32'h0, Salt};
  /* verilator lint_on PROCASSINIT */

  error_range_t error_ranges[$];
  write_hold_t  write_holds[$];
  int unsigned  held_writes;             // bursts whose response a hold delayed
  int unsigned  id_rd_latency [NumIds];  // fixed latency of an ID, 0 for the common range
  int unsigned  id_wr_latency [NumIds];
  addr_t        win_base[NumIds][4];
  addr_t        win_limit[NumIds][4];
  bit           win_read[NumIds][4];
  bit           win_write[NumIds][4];

  // STATE
  logic [LineBits-1:0]      image [line_index_t];
  logic [AxiDataWidth-1:0]  wbeat_data_q [longint unsigned];
  logic [AxiStrbWidth-1:0]  wbeat_strb_q [longint unsigned];
  int unsigned              w_early_beats [longint unsigned];  // W bursts ahead of their AW
  burst_t                   aw_wait_q[$];     // addresses whose data is incomplete
  burst_t                   rd_q [NumIds][$];
  burst_t                   wr_q [NumIds][$];
  int unsigned              rd_beat [NumIds];
  longint unsigned          aw_count;
  longint unsigned          w_burst_count;
  int unsigned              w_beats_current;
  longint unsigned          serial_count;
  bit                       r_in_burst;
  id_t                      r_id;
  longint unsigned          cycle_q;

  log_entry_t               log_q[$];
  int unsigned              protocol_errors;
  int unsigned              isolation_errors;
  int unsigned              rd_bursts [NumIds];
  int unsigned              wr_bursts [NumIds];
  longint unsigned          rd_bytes [NumIds];
  longint unsigned          wr_bytes [NumIds];
  int unsigned              rd_errors_sent [NumIds];
  int unsigned              wr_errors_sent [NumIds];
  int unsigned              dropped_at_reset;

  // CONFIGURATION TASKS
  task automatic reseed(input int unsigned seed);
    rng_q = rng_seed(seed, Salt);
  endtask

  task automatic set_random_mode();
    rd_latency_min = 1;
    rd_latency_max = 400;
    wr_latency_min = 1;
    wr_latency_max = 400;
    aw_stall_percent = 20;
    w_stall_percent = 20;
    ar_stall_percent = 20;
    r_gap_percent = 20;
    b_gap_percent = 20;
    w_hold_mid = 1'b0;
    max_reads = 0;
    max_writes = 0;
    reorder = 1'b1;
    interleave = 1'b1;
    rd_error_permille = 0;
    wr_error_permille = 0;
    error_ranges.delete();
    write_holds.delete();
    clear_latency_overrides();
  endtask

  // Fixed latency, no stalls, no gaps, responses in order of readiness.
  task automatic set_benchmark_mode(input int unsigned latency);
    set_latency(latency, latency, latency, latency);
    set_backpressure(0, 0, 0, 0, 0);
    max_reads = 0;
    max_writes = 0;
    reorder = 1'b0;
    interleave = 1'b0;
    rd_error_permille = 0;
    wr_error_permille = 0;
    error_ranges.delete();
  endtask

  task automatic set_latency(input int unsigned rd_min, input int unsigned rd_max,
                             input int unsigned wr_min, input int unsigned wr_max);
    rd_latency_min = rd_min;
    rd_latency_max = (rd_max < rd_min) ? rd_min : rd_max;
    wr_latency_min = wr_min;
    wr_latency_max = (wr_max < wr_min) ? wr_min : wr_max;
  endtask

  task automatic set_backpressure(input int unsigned aw_percent, input int unsigned w_percent,
                                  input int unsigned ar_percent, input int unsigned r_percent,
                                  input int unsigned b_percent);
    aw_stall_percent = aw_percent;
    w_stall_percent = w_percent;
    ar_stall_percent = ar_percent;
    r_gap_percent = r_percent;
    b_gap_percent = b_percent;
  endtask

  // Holds the write burst in progress half sent, from its first beat on, until released.
  task automatic hold_write_data(input bit hold);
    w_hold_mid = hold;
  endtask

  task automatic set_ordering(input bit reorder_ids, input bit interleave_reads);
    reorder = reorder_ids;
    interleave = interleave_reads;
  endtask

  task automatic add_error_range(input addr_t base, input addr_t limit, input bit on_read,
                                 input bit on_write, input logic [1:0] resp);
    error_range_t range;
    range.base = base;
    range.limit = limit;
    range.on_read = on_read;
    range.on_write = on_write;
    range.resp = resp;
    error_ranges.push_back(range);
  endtask

  // Fixed latencies of one ID, which take the place of the common range. Zero restores it.
  task automatic set_id_latency(input int unsigned id, input int unsigned rd_latency,
                                input int unsigned wr_latency);
    id_rd_latency[id] = rd_latency;
    id_wr_latency[id] = wr_latency;
  endtask

  task automatic clear_latency_overrides();
    for (int id = 0; id < NumIds; id++) begin
      id_rd_latency[id] = 0;
      id_wr_latency[id] = 0;
    end
  endtask

  task automatic clear_errors();
    error_ranges.delete();
    rd_error_permille = 0;
    wr_error_permille = 0;
  endtask

  // Write responses of bursts that touch [base, limit], of one ID or of all (-1), wait the given
  // clocks after their data is complete, or with zero until release_write_responses. Later
  // bursts of the same ID wait behind them, as AXI orders responses per ID.
  task automatic hold_write_responses(input int id, input addr_t base, input addr_t limit,
                                      input longint unsigned clocks);
    write_hold_t hold;
    hold.id = id;
    hold.base = base;
    hold.limit = limit;
    hold.clocks = clocks;
    write_holds.push_back(hold);
  endtask

  // Ends every hold. Bursts held until release respond from the next clock on.
  task automatic release_write_responses();
    write_holds.delete();
    for (int id = 0; id < NumIds; id++) begin
      for (int i = 0; i < wr_q[id].size(); i++) wr_q[id][i].held = 1'b0;
    end
  endtask

  function automatic int unsigned held_write_count();
    int unsigned count;
    count = 0;
    for (int id = 0; id < NumIds; id++) begin
      for (int i = 0; i < wr_q[id].size(); i++) if (wr_q[id][i].held) count++;
    end
    return count;
  endfunction

  task automatic set_random_errors(input int unsigned rd_permille, input int unsigned wr_permille,
                                   input logic [1:0] resp);
    rd_error_permille = rd_permille;
    wr_error_permille = wr_permille;
    random_error_resp = resp;
  endtask

  // Windows that every burst of an ID must lie in, mirrored from the context registers.
  task automatic set_window(input int unsigned id, input int unsigned window, input addr_t base,
                            input addr_t limit, input bit read, input bit write);
    win_base[id][window] = base;
    win_limit[id][window] = limit;
    win_read[id][window] = read;
    win_write[id][window] = write;
  endtask

  task automatic clear_windows();
    for (int id = 0; id < NumIds; id++) begin
      for (int window = 0; window < 4; window++) begin
        set_window(id, window, '0, '0, 1'b0, 1'b0);
      end
    end
  endtask

  task automatic clear_log();
    log_q.delete();
  endtask

  task automatic clear_stats();
    for (int id = 0; id < NumIds; id++) begin
      rd_bursts[id] = 0;
      wr_bursts[id] = 0;
      rd_bytes[id] = 0;
      wr_bytes[id] = 0;
      rd_errors_sent[id] = 0;
      wr_errors_sent[id] = 0;
    end
    dropped_at_reset = 0;
    held_writes = 0;
  endtask

  // IMAGE ACCESS
  function automatic void clear_image();
    image.delete();
  endfunction

  function automatic byte_t read_byte(input addr_t addr);
    line_index_t line;
    line = addr[AddrWidth-1:6];
    if (!image.exists(line)) return fill_byte;
    return image[line][8*addr[5:0]+:8];
  endfunction

  function automatic void write_byte(input addr_t addr, input byte_t value);
    line_index_t line;
    line = addr[AddrWidth-1:6];
    if (!image.exists(line)) image[line] = {LineBytes{fill_byte}};
    image[line][8*addr[5:0]+:8] = value;
  endfunction

  function automatic logic [31:0] read_word(input addr_t addr);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = read_byte(addr + addr_t'(i));
    return value;
  endfunction

  function automatic void write_word(input addr_t addr, input logic [31:0] value);
    for (int i = 0; i < 4; i++) write_byte(addr + addr_t'(i), value[8*i+:8]);
  endfunction

  function automatic logic [LineBits-1:0] read_line(input addr_t addr);
    logic [LineBits-1:0] value;
    if (addr[5:0] == 6'd0) begin
      if (image.exists(addr[AddrWidth-1:6])) return image[addr[AddrWidth-1:6]];
      return {LineBytes{fill_byte}};
    end
    for (int i = 0; i < LineBytes; i++) value[8*i+:8] = read_byte(addr + addr_t'(i));
    return value;
  endfunction

  function automatic void write_line(input addr_t addr, input logic [LineBits-1:0] value);
    if (addr[5:0] == 6'd0) image[addr[AddrWidth-1:6]] = value;
    else for (int i = 0; i < LineBytes; i++) write_byte(addr + addr_t'(i), value[8*i+:8]);
  endfunction

  function automatic void load_bytes(input addr_t addr, input bytes_t data);
    foreach (data[i]) write_byte(addr + addr_t'(i), data[i]);
  endfunction

  function automatic void load_words(input addr_t addr, input words_t words);
    foreach (words[i]) write_word(addr + addr_t'(4 * i), words[i]);
  endfunction

  function automatic void fill(input addr_t addr, input int unsigned length, input byte_t value);
    for (int unsigned i = 0; i < length; i++) write_byte(addr + addr_t'(i), value);
  endfunction

  task automatic read_bytes(input addr_t addr, input int unsigned length, output bytes_t data);
    data.delete();
    for (int unsigned i = 0; i < length; i++) data.push_back(read_byte(addr + addr_t'(i)));
  endtask

  // Compares a region with the expected bytes, reports up to max_report mismatches by offset
  // and returns the mismatch count.
  task automatic compare_bytes(input string name, input addr_t addr, input bytes_t expected,
                               input int unsigned max_report, output int unsigned mismatches);
    byte_t actual;
    mismatches = 0;
    foreach (expected[i]) begin
      actual = read_byte(addr + addr_t'(i));
      if (actual !== expected[i]) begin
        if (mismatches < max_report) begin
          $display("[%0t] %s: byte 0x%08h (offset %0d) is %02h, expected %02h", $time, name,
                   addr + addr_t'(i), i, actual, expected[i]);
        end
        mismatches++;
      end
    end
    if (mismatches > max_report) begin
      $display("[%0t] %s: %0d mismatches in all", $time, name, mismatches);
    end
  endtask

  task automatic dump(input addr_t addr, input int unsigned length);
    string text;
    for (int unsigned offset = 0; offset < length; offset += 16) begin
      text = $sformatf("%08h:", addr + addr_t'(offset));
      for (int unsigned i = offset; i < offset + 16 && i < length; i++) begin
        text = {text, $sformatf(" %02h", read_byte(addr + addr_t'(i)))};
      end
      $display("%s", text);
    end
  endtask

  // STATUS
  function automatic int unsigned outstanding_reads(input int unsigned id);
    return rd_q[id].size();
  endfunction

  // Writes whose address or data has been accepted and whose response has not been sent.
  function automatic int unsigned outstanding_writes(input int unsigned id);
    int unsigned count;
    count = wr_q[id].size();
    foreach (aw_wait_q[i]) if (aw_wait_q[i].id == id_t'(id)) count++;
    return count;
  endfunction

  // Bytes of the bursts of an ID accepted on AR and AW in clocks [first, last], from the log.
  function automatic longint unsigned bytes_issued(input int unsigned id,
                                                   input longint unsigned first,
                                                   input longint unsigned last);
    longint unsigned bytes;
    bytes = 0;
    foreach (log_q[i]) begin
      if (int'(log_q[i].id) == id && log_q[i].cycle >= first && log_q[i].cycle <= last) begin
        bytes += longint'(log_q[i].len + 1) * AxiBeatBytes;
      end
    end
    return bytes;
  endfunction

  function automatic longint unsigned largest_burst(input int unsigned id,
                                                    input longint unsigned first,
                                                    input longint unsigned last);
    longint unsigned bytes;
    bytes = 0;
    foreach (log_q[i]) begin
      if (int'(log_q[i].id) == id && log_q[i].cycle >= first && log_q[i].cycle <= last &&
          longint'(log_q[i].len + 1) * AxiBeatBytes > bytes) begin
        bytes = longint'(log_q[i].len + 1) * AxiBeatBytes;
      end
    end
    return bytes;
  endfunction

  // Clock of the first burst of an ID at or after from that touches [base, limit], or 0.
  function automatic longint unsigned first_burst_in(input int unsigned id, input bit write,
                                                     input addr_t base, input addr_t limit,
                                                     input longint unsigned from);
    foreach (log_q[i]) begin
      if (int'(log_q[i].id) == id && log_q[i].write == write && log_q[i].cycle >= from &&
          log_q[i].addr <= limit &&
          log_q[i].addr + addr_t'((log_q[i].len + 1) * AxiBeatBytes - 1) >= base) begin
        return log_q[i].cycle;
      end
    end
    return 0;
  endfunction

  function automatic bit idle();
    if (aw_wait_q.size() != 0 || w_beats_current != 0 || w_burst_count > aw_count) return 1'b0;
    for (int id = 0; id < NumIds; id++) begin
      if (rd_q[id].size() != 0 || wr_q[id].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic longint unsigned cycle();
    return cycle_q;
  endfunction

  // INTERNALS
  function automatic logic [1:0] injected_resp(input bit write, input addr_t addr,
                                               input int unsigned len);
    addr_t last;
    last = addr + addr_t'((len + 1) * AxiBeatBytes - 1);
    foreach (error_ranges[i]) begin
      if ((write ? error_ranges[i].on_write : error_ranges[i].on_read) &&
          addr <= error_ranges[i].limit && last >= error_ranges[i].base) begin
        return error_ranges[i].resp;
      end
    end
    if (rng_permille(rng_q, write ? wr_error_permille : rd_error_permille)) begin
      return random_error_resp;
    end
    return 2'(RespOkay);
  endfunction

  function automatic void check_window(input bit write, input id_t id, input addr_t addr,
                                       input int unsigned len);
    addr_t last;
    bit in_window;
    if (!window_check) return;
    last = addr + addr_t'((len + 1) * AxiBeatBytes - 1);
    in_window = 1'b0;
    for (int window = 0; window < 4; window++) begin
      if ((write ? win_write[id][window] : win_read[id][window]) &&
          addr >= win_base[id][window] && last <= win_limit[id][window] && last >= addr) begin
        in_window = 1'b1;
      end
    end
    if (!in_window) begin
      isolation_errors++;
      $error("%m: %s burst of ID %0d at 0x%08h, %0d beats, outside its windows",
             write ? "write" : "read", id, addr, len + 1);
    end
  endfunction

  // Reports the first errors only, because one fault tends to repeat every cycle.
  function automatic void protocol_error(input string text);
    protocol_errors++;
    if (protocol_errors <= 10) $error("%m: %s", text);
  endfunction

  // Beats are bus-aligned, so a beat lies within one line.
  function automatic logic [AxiDataWidth-1:0] read_beat(input addr_t addr);
    logic [AxiDataWidth-1:0] beat;
    logic [LineBits-1:0] line;
    if (addr % AxiBeatBytes == 0) begin
      line = read_line({addr[AddrWidth-1:6], 6'd0});
      return line[8*addr[5:0]+:AxiDataWidth];
    end
    for (int i = 0; i < AxiBeatBytes; i++) beat[8*i+:8] = read_byte(addr + addr_t'(i));
    return beat;
  endfunction

  function automatic void apply_write(input burst_t burst);
    longint unsigned key;
    addr_t beat_addr;
    for (int unsigned beat = 0; beat <= burst.len; beat++) begin
      key = burst.serial * 256 + longint'(beat);
      beat_addr = burst.addr + addr_t'(beat * AxiBeatBytes);
      if (beat_addr % AxiBeatBytes == 0) begin
        logic [LineBits-1:0] line;
        int unsigned offset;
        line = read_line({beat_addr[AddrWidth-1:6], 6'd0});
        offset = int'(beat_addr[5:0]);
        for (int i = 0; i < AxiBeatBytes; i++) begin
          if (wbeat_strb_q[key][i]) line[8*(offset+i)+:8] = wbeat_data_q[key][8*i+:8];
        end
        write_line({beat_addr[AddrWidth-1:6], 6'd0}, line);
      end else begin
        for (int i = 0; i < AxiBeatBytes; i++) begin
          if (wbeat_strb_q[key][i]) write_byte(beat_addr + addr_t'(i), wbeat_data_q[key][8*i+:8]);
        end
      end
      wbeat_data_q.delete(key);
      wbeat_strb_q.delete(key);
    end
  endfunction

  function automatic void add_log(input bit write, input burst_t burst);
    log_entry_t entry;
    if (!log_enable) return;
    entry.write = write;
    entry.id = burst.id;
    entry.addr = burst.addr;
    entry.len = burst.len;
    entry.resp = burst.resp;
    entry.cycle = cycle_q;
    log_q.push_back(entry);
  endfunction

  function automatic longint unsigned read_latency(input id_t id);
    if (id_rd_latency[id] != 0) return longint'(id_rd_latency[id]);
    return longint'(rng_range(rng_q, rd_latency_min, rd_latency_max));
  endfunction

  // An address and its complete data make a write burst that waits for its response.
  function automatic void write_complete(input burst_t burst);
    burst_t ready;
    addr_t last;
    bit matched;
    ready = burst;
    ready.due = cycle_q + ((id_wr_latency[burst.id] != 0) ? longint'(id_wr_latency[burst.id])
        : longint'(rng_range(rng_q, wr_latency_min, wr_latency_max)));
    ready.held = 1'b0;
    last = burst.addr + addr_t'((burst.len + 1) * AxiBeatBytes - 1);
    matched = 1'b0;
    foreach (write_holds[i]) begin
      if ((write_holds[i].id < 0 || id_t'(write_holds[i].id) == burst.id) &&
          burst.addr <= write_holds[i].limit && last >= write_holds[i].base) begin
        matched = 1'b1;
        if (write_holds[i].clocks == 0) ready.held = 1'b1;
        else if (ready.due < cycle_q + write_holds[i].clocks) begin
          ready.due = cycle_q + write_holds[i].clocks;
        end
      end
    end
    if (matched) held_writes++;
    wr_q[ready.id].push_back(ready);
  endfunction

  function automatic int unsigned reads_in_flight();
    int unsigned count;
    count = 0;
    for (int id = 0; id < NumIds; id++) count += rd_q[id].size();
    return count;
  endfunction

  function automatic int unsigned writes_in_flight();
    int unsigned count;
    count = aw_wait_q.size();
    for (int id = 0; id < NumIds; id++) count += wr_q[id].size();
    return count;
  endfunction

  // Picks the ID whose head burst responds next, or -1.
  function automatic int pick_id(input bit write);
    int candidates[$];
    int oldest;
    longint unsigned oldest_due;
    for (int id = 0; id < NumIds; id++) begin
      if (write ? (wr_q[id].size() != 0 && wr_q[id][0].due <= cycle_q && !wr_q[id][0].held)
                : (rd_q[id].size() != 0 && rd_q[id][0].due <= cycle_q)) begin
        candidates.push_back(id);
      end
    end
    if (candidates.size() == 0) return -1;
    if (reorder) return candidates[rng_range(rng_q, 0, candidates.size() - 1)];
    oldest = candidates[0];
    oldest_due = write ? wr_q[oldest][0].due : rd_q[oldest][0].due;
    foreach (candidates[i]) begin
      if ((write ? wr_q[candidates[i]][0].due : rd_q[candidates[i]][0].due) < oldest_due) begin
        oldest = candidates[i];
        oldest_due = write ? wr_q[oldest][0].due : rd_q[oldest][0].due;
      end
    end
    return oldest;
  endfunction

  // CYCLE COUNT
  always @(posedge clk_i) begin
    cycle_q <= cycle_q + 1;
  end

  // CHANNELS
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
      rvalid_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= '0;
      rlast_o <= 1'b0;
      for (int id = 0; id < NumIds; id++) begin
        dropped_at_reset += rd_q[id].size() + wr_q[id].size();
        rd_q[id].delete();
        wr_q[id].delete();
        rd_beat[id] = 0;
      end
      dropped_at_reset += aw_wait_q.size();
      aw_wait_q.delete();
      wbeat_data_q.delete();
      wbeat_strb_q.delete();
      w_early_beats.delete();
      aw_count = 0;
      w_burst_count = 0;
      w_beats_current = 0;
      serial_count = 0;
      r_in_burst = 1'b0;
      r_id = '0;
    end else begin
      burst_t burst;
      bit b_free;
      bit r_free;
      int id;

      // Read address
      if (arvalid_i && arready_o) begin
        burst.id = arid_i;
        burst.addr = araddr_i;
        burst.len = int'(arlen_i);
        burst.resp = injected_resp(1'b0, araddr_i, int'(arlen_i));
        burst.due = cycle_q + read_latency(arid_i);
        burst.serial = serial_count++;
        burst.held = 1'b0;
        rd_q[arid_i].push_back(burst);
        rd_bursts[arid_i]++;
        rd_bytes[arid_i] += (longint'(arlen_i) + 1) * AxiBeatBytes;
        check_window(1'b0, arid_i, araddr_i, int'(arlen_i));
        add_log(1'b0, burst);
        if (trace) begin
          $display("[%0t] %m AR id %0d addr %08h len %0d resp %0d", $time, arid_i, araddr_i,
                   arlen_i, burst.resp);
        end
      end

      // Write address
      if (awvalid_i && awready_o) begin
        burst.id = awid_i;
        burst.addr = awaddr_i;
        burst.len = int'(awlen_i);
        burst.resp = injected_resp(1'b1, awaddr_i, int'(awlen_i));
        burst.due = 0;
        burst.serial = aw_count;
        burst.held = 1'b0;
        wr_bursts[awid_i]++;
        wr_bytes[awid_i] += (longint'(awlen_i) + 1) * AxiBeatBytes;
        check_window(1'b1, awid_i, awaddr_i, int'(awlen_i));
        add_log(1'b1, burst);
        if (trace) begin
          $display("[%0t] %m AW id %0d addr %08h len %0d resp %0d", $time, awid_i, awaddr_i,
                   awlen_i, burst.resp);
        end
        if (aw_count < w_burst_count) begin
          if (w_early_beats[aw_count] != int'(awlen_i) + 1) begin
            protocol_error($sformatf("write burst %0d had %0d W beats, AWLEN gives %0d",
                                     aw_count, w_early_beats[aw_count], awlen_i + 1));
          end
          w_early_beats.delete(aw_count);
          write_complete(burst);
        end else begin
          if (aw_count == w_burst_count && w_beats_current > int'(awlen_i) + 1) begin
            protocol_error($sformatf("write burst %0d has %0d W beats before its AW of %0d",
                                     aw_count, w_beats_current, awlen_i + 1));
          end
          aw_wait_q.push_back(burst);
        end
        aw_count++;
      end

      // Write data
      if (wvalid_i && wready_o) begin
        longint unsigned key;
        key = w_burst_count * 256 + longint'(w_beats_current);
        wbeat_data_q[key] = wdata_i;
        wbeat_strb_q[key] = wstrb_i;
        if (w_burst_count < aw_count) begin
          // The address is known, so WLAST is checked beat by beat.
          if (aw_wait_q.size() == 0) begin
            protocol_error("W beat without a waiting address");
          end else if (wlast_i != (w_beats_current == aw_wait_q[0].len)) begin
            protocol_error($sformatf("WLAST %0d on beat %0d of a %0d-beat burst", wlast_i,
                                     w_beats_current, aw_wait_q[0].len + 1));
          end
        end else if (!wlast_i && w_beats_current == 255) begin
          protocol_error("W burst longer than 256 beats");
        end
        w_beats_current++;
        if (wlast_i) begin
          if (w_burst_count < aw_count) begin
            if (aw_wait_q.size() != 0) begin
              write_complete(aw_wait_q.pop_front());
            end
          end else begin
            w_early_beats[w_burst_count] = w_beats_current;
          end
          w_burst_count++;
          w_beats_current = 0;
        end
      end

      // Write response
      b_free = !bvalid_o || bready_i;
      if (bvalid_o && bready_i) begin
        burst = wr_q[bid_o].pop_front();
        if (int'(burst.resp) == RespOkay) apply_write(burst);
        else begin
          wr_errors_sent[bid_o]++;
          for (int unsigned beat = 0; beat <= burst.len; beat++) begin
            wbeat_data_q.delete(burst.serial * 256 + longint'(beat));
            wbeat_strb_q.delete(burst.serial * 256 + longint'(beat));
          end
        end
        if (trace) begin
          $display("[%0t] %m B id %0d addr %08h resp %0d", $time, bid_o, burst.addr, burst.resp);
        end
      end
      if (b_free) begin
        bvalid_o <= 1'b0;
        id = pick_id(1'b1);
        if (id >= 0 && !rng_percent(rng_q, b_gap_percent)) begin
          bvalid_o <= 1'b1;
          bid_o <= id_t'(id);
          bresp_o <= wr_q[id][0].resp;
        end
      end

      // Read data, sampled from the image when the beat is offered
      r_free = !rvalid_o || rready_i;
      if (rvalid_o && rready_i) begin
        if (rlast_o) begin
          burst = rd_q[rid_o].pop_front();
          if (int'(burst.resp) != RespOkay) rd_errors_sent[rid_o]++;
          rd_beat[rid_o] = 0;
          r_in_burst = 1'b0;
        end else begin
          rd_beat[rid_o]++;
        end
      end
      if (r_free) begin
        rvalid_o <= 1'b0;
        if (r_in_burst && !interleave) id = int'(r_id);
        else id = pick_id(1'b0);
        if (id >= 0 && !rng_percent(rng_q, r_gap_percent)) begin
          burst = rd_q[id][0];
          rvalid_o <= 1'b1;
          rid_o <= id_t'(id);
          rdata_o <= (int'(burst.resp) == RespOkay)
              ? read_beat(burst.addr + addr_t'(rd_beat[id] * AxiBeatBytes)) : '0;
          rresp_o <= burst.resp;
          rlast_o <= (rd_beat[id] == burst.len);
          r_in_burst = (rd_beat[id] != burst.len);
          r_id = id_t'(id);
        end
      end

      // Address and data readiness
      awready_o <= !rng_percent(rng_q, aw_stall_percent) &&
                   (max_writes == 0 || writes_in_flight() < max_writes);
      wready_o <= !rng_percent(rng_q, w_stall_percent) && !(w_hold_mid && w_beats_current != 0);
      arready_o <= !rng_percent(rng_q, ar_stall_percent) &&
                   (max_reads == 0 || reads_in_flight() < max_reads);
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

  // MASTER PROTOCOL
  `CHR_ASSERT(aw_stable, awvalid_i && !awready_o |=> awvalid_i && $stable({awid_i, awaddr_i,
      awlen_i, awsize_i, awburst_i, awcache_i, awprot_i}))
  `CHR_ASSERT(w_stable, wvalid_i && !wready_o |=> wvalid_i && $stable({wdata_i, wstrb_i,
      wlast_i}))
  `CHR_ASSERT(ar_stable, arvalid_i && !arready_o |=> arvalid_i && $stable({arid_i, araddr_i,
      arlen_i, arsize_i, arburst_i, arcache_i, arprot_i}))
  `CHR_ASSERT(aw_incr, awvalid_i |-> awburst_i == BurstIncr)
  `CHR_ASSERT(ar_incr, arvalid_i |-> arburst_i == BurstIncr)
  `CHR_ASSERT(aw_full_size, awvalid_i |-> awsize_i == FullSize)
  `CHR_ASSERT(ar_full_size, arvalid_i |-> arsize_i == FullSize)
  `CHR_ASSERT(aw_aligned, awvalid_i |-> awaddr_i % AxiBeatBytes == 0)
  `CHR_ASSERT(ar_aligned, arvalid_i |-> araddr_i % AxiBeatBytes == 0)
  `CHR_ASSERT(aw_no_4k_cross, awvalid_i |-> 32'(awaddr_i[11:0]) + (32'(awlen_i) + 1) *
      AxiBeatBytes <= 4096)
  `CHR_ASSERT(ar_no_4k_cross, arvalid_i |-> 32'(araddr_i[11:0]) + (32'(arlen_i) + 1) *
      AxiBeatBytes <= 4096)
  `CHR_ASSERT(aw_attributes, awvalid_i |-> awcache_i == CacheExpected && awprot_i == 3'b000)
  `CHR_ASSERT(ar_attributes, arvalid_i |-> arcache_i == CacheExpected && arprot_i == 3'b000)
  `CHR_ASSERT_KNOWN(aw_valid_known, awvalid_i)
  `CHR_ASSERT_KNOWN(w_valid_known, wvalid_i)
  `CHR_ASSERT_KNOWN(ar_valid_known, arvalid_i)
  `CHR_ASSERT_KNOWN(b_ready_known, bready_i)
  `CHR_ASSERT_KNOWN(r_ready_known, rready_i)
  `CHR_ASSERT(aw_payload_known, awvalid_i |-> !$isunknown({awid_i, awaddr_i, awlen_i, awsize_i,
      awburst_i, awcache_i, awprot_i}))
  `CHR_ASSERT(w_payload_known, wvalid_i |-> !$isunknown({wstrb_i, wlast_i}))
  `CHR_ASSERT(ar_payload_known, arvalid_i |-> !$isunknown({arid_i, araddr_i, arlen_i, arsize_i,
      arburst_i, arcache_i, arprot_i}))

  // The same rules checked at each clock edge, so that a violation is counted against the
  // running test.
  logic                    aw_held_q;
  logic                    w_held_q;
  logic                    ar_held_q;
  logic [63:0]             aw_payload_q;
  logic [AxiDataWidth+AxiStrbWidth:0] w_payload_q;
  logic [63:0]             ar_payload_q;

  function automatic void check_address(input string channel, input addr_t addr,
                                        input logic [7:0] len, input logic [2:0] size,
                                        input logic [1:0] burst, input logic [3:0] cache,
                                        input logic [2:0] prot);
    if (burst != BurstIncr || size != FullSize || addr % AxiBeatBytes != 0 ||
        32'(addr[11:0]) + (32'(len) + 1) * AxiBeatBytes > 4096 || cache != CacheExpected ||
        prot != 3'b000) begin
      protocol_error($sformatf("%s burst at 0x%08h: len %0d size %0d burst %0d cache %b prot %b",
                               channel, addr, len, size, burst, cache, prot));
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      w_held_q <= 1'b0;
      ar_held_q <= 1'b0;
    end else begin
      if (aw_held_q && (!awvalid_i || aw_payload_q != 64'({awid_i, awaddr_i, awlen_i, awsize_i,
          awburst_i, awcache_i, awprot_i}))) begin
        protocol_error("AW changed while stalled");
      end
      if (w_held_q && (!wvalid_i || w_payload_q != {wdata_i, wstrb_i, wlast_i})) begin
        protocol_error("W changed while stalled");
      end
      if (ar_held_q && (!arvalid_i || ar_payload_q != 64'({arid_i, araddr_i, arlen_i, arsize_i,
          arburst_i, arcache_i, arprot_i}))) begin
        protocol_error("AR changed while stalled");
      end
      if (awvalid_i) check_address("write", awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i,
                                   awprot_i);
      if (arvalid_i) check_address("read", araddr_i, arlen_i, arsize_i, arburst_i, arcache_i,
                                   arprot_i);
      aw_held_q <= awvalid_i && !awready_o;
      w_held_q <= wvalid_i && !wready_o;
      ar_held_q <= arvalid_i && !arready_o;
      aw_payload_q <= 64'({awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i});
      w_payload_q <= {wdata_i, wstrb_i, wlast_i};
      ar_payload_q <= 64'({arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arcache_i, arprot_i});
    end
  end

  // Valid outputs of the master are low while it is in reset. A run that starts the block in
  // two states (+two_state_start) skips the first edge, because a reset that is already low
  // at time 0 gives such a start no falling edge and its flops take the reset at that edge.
  bit two_state_start;
  initial two_state_start = $test$plusargs("two_state_start");

  always @(posedge clk_i) begin
    if (!rst_ni && !(two_state_start && cycle_q == 0) &&
        (awvalid_i !== 1'b0 || wvalid_i !== 1'b0 || arvalid_i !== 1'b0)) begin
      protocol_error("master valid during reset");
    end
  end

endmodule
