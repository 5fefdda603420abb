// Unit test of chr_tile_buf: clear, load, plane writes, resolve, store, save, restore, drop and halt.
module tb_chr_tile_buf;
  import chr_pkg::*;
  import tb_chr_tile_buf_model_pkg::*;

  localparam int BeatBytes = AxiDataWidth / 8;
  localparam int NumJobs = 48;
  localparam int NumSaves = 8;
  localparam int NumDrops = 12;
  localparam int NumWrapDrops = 32;  // drops that bring a slot's generation round
  localparam int NumHalts = 4;
  localparam int NumClearRounds = 6;  // release clocks swept to line up both slots' clears
  localparam int BothJobs = 2 + 3 + 3 * NumClearRounds;
  localparam int TotalJobs = NumJobs + NumSaves + 2 * NumDrops + 4 + 2 * NumHalts + BothJobs + 2;
  localparam int WritesPerJob = 40;
  localparam format_e Formats[8] = '{FMT_RGBA8, FMT_SRGB8_A8, FMT_RGB565, FMT_RGBA4, FMT_RGB10A2,
                                     FMT_R8, FMT_RG8, FMT_RGBA16F};

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int   errors = 0;
  int   checks = 0;

  always #5 clk_i = !clk_i;

  // DUT
  logic                               prep_valid = 1'b0;
  logic                               prep_ready;
  tile_job_t                          prep = '0;
  logic                               prep_done;
  slot_t                              prep_done_slot;
  logic                               store_valid = 1'b0;
  logic                               store_ready;
  slot_t                              store_slot = '0;
  ctx_t                               store_ctx = '0;
  logic                               store_discard = 1'b0;
  logic                               store_save = 1'b0;
  resume_t                            store_resume = '0;
  logic                               prep_drop = 1'b0;
  slot_t                              prep_drop_slot = '0;
  hiz_bound_t  [NumSlots-1:0][NumBlocks-1:0] hiz_bounds = '0;
  logic        [NumContexts-1:0]      wr_room = '1;
  logic                               store_sent;
  slot_t                              store_sent_slot;
  logic                               store_acked;
  ctx_t                               store_acked_ctx;
  logic        [NumLanes-1:0]         zrd_valid = '0;
  plane_rd_t   [NumLanes-1:0]         zrd = '0;
  word_t       [NumLanes-1:0]         zrd_data;
  logic        [NumLanes-1:0]         zwr_valid = '0;
  plane_wr_t   [NumLanes-1:0]         zwr = '0;
  logic        [NumLanes-1:0]         crd_valid = '0;
  plane_rd_t   [NumLanes-1:0]         crd = '0;
  word_t       [NumLanes-1:0]         crd_data;
  logic        [NumLanes-1:0]         cwr_valid = '0;
  plane_wr_t   [NumLanes-1:0]         cwr = '0;
  logic                               rd_req_valid;
  logic                               rd_req_ready = 1'b0;
  mem_rd_req_t                        rd_req;
  logic                               rd_rsp_valid = 1'b0;
  logic                               rd_rsp_ready;
  mem_rd_rsp_t                        rd_rsp = '0;
  logic                               wr_req_valid;
  logic                               wr_req_ready = 1'b0;
  mem_wr_req_t                        wr_req;
  logic                               wr_dat_valid;
  logic                               wr_dat_ready = 1'b0;
  mem_wr_dat_t                        wr_dat;
  logic                               wr_rsp_valid = 1'b0;
  logic                               wr_rsp_ready;
  mem_wr_rsp_t                        wr_rsp = '0;
  logic                               hiz_clr_valid;
  slot_t                              hiz_clr_slot;
  depth_t                             hiz_clr_z;
  logic                               hiz_set_valid;
  hiz_set_t                           hiz_set;

  chr_tile_buf u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .prep_valid_i     (prep_valid),
      .prep_ready_o     (prep_ready),
      .prep_i           (prep),
      .prep_done_o      (prep_done),
      .prep_done_slot_o (prep_done_slot),
      .prep_drop_i      (prep_drop),
      .prep_drop_slot_i (prep_drop_slot),
      .store_valid_i    (store_valid),
      .store_ready_o    (store_ready),
      .store_slot_i     (store_slot),
      .store_ctx_i      (store_ctx),
      .store_discard_i  (store_discard),
      .store_save_i     (store_save),
      .store_resume_i   (store_resume),
      .store_sent_o     (store_sent),
      .store_sent_slot_o(store_sent_slot),
      .store_acked_o    (store_acked),
      .store_acked_ctx_o(store_acked_ctx),
      .zrd_valid_i      (zrd_valid),
      .zrd_i            (zrd),
      .zrd_data_o       (zrd_data),
      .zwr_valid_i      (zwr_valid),
      .zwr_i            (zwr),
      .crd_valid_i      (crd_valid),
      .crd_i            (crd),
      .crd_data_o       (crd_data),
      .cwr_valid_i      (cwr_valid),
      .cwr_i            (cwr),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_ready_i   (rd_req_ready),
      .rd_req_o         (rd_req),
      .rd_room_i        ('1),
      .rd_drop_o        (rd_drop),
      .rd_rsp_valid_i   (rd_rsp_valid),
      .rd_rsp_ready_o   (rd_rsp_ready),
      .rd_rsp_i         (rd_rsp),
      .wr_req_valid_o   (wr_req_valid),
      .wr_req_ready_i   (wr_req_ready),
      .wr_req_o         (wr_req),
      .wr_dat_valid_o   (wr_dat_valid),
      .wr_dat_ready_i   (wr_dat_ready),
      .wr_dat_o         (wr_dat),
      .wr_rsp_valid_i   (wr_rsp_valid),
      .wr_rsp_ready_o   (wr_rsp_ready),
      .wr_rsp_i         (wr_rsp),
      .hiz_clr_valid_o  (hiz_clr_valid),
      .hiz_clr_slot_o   (hiz_clr_slot),
      .hiz_clr_z_o      (hiz_clr_z),
      .hiz_set_valid_o  (hiz_set_valid),
      .hiz_set_o        (hiz_set),
      .hiz_bounds_i     (hiz_bounds),
      .wr_room_i        (wr_room)
  );

  // MEMORY
  logic [7:0] memory[logic [31:0]];
  logic [31:0] write_low;  // bytes the running store may write
  logic [31:0] write_high;
  logic [31:0] depth_low;
  logic [31:0] depth_high;
  logic [31:0] save_low;
  logic [31:0] save_high;
  logic [31:0] other_low = '0;  // a second store at once
  logic [31:0] other_high = '0;
  logic [31:0] other_depth_low = '0;
  logic [31:0] other_depth_high = '0;
  bit          save_expected = 1'b0;  // exempt writes of a save

  function automatic logic [7:0] read_byte(input logic [31:0] address);
    return memory.exists(address) ? memory[address] : 8'h00;
  endfunction

  // Read responder: requests in order, beats with random gaps
  mem_rd_req_t read_queue[$];
  int          read_beats[$];  // beats sent of each queued read
  logic [NumContexts-1:0] rd_drop;
  int          drop_pulses = 0;
  ctx_t        drop_ctx = '0;
  bit          read_hold = 1'b0;  // no beats while set
  bit          read_steady = 1'b0;  // every request taken at once and a beat every clock
  bit          read_mix = 1'b0;  // beats of the oldest read of another context go in between
  bit          read_turn = 1'b0;
  bit          port_stall = 1'b0;  // no request taken while set
  int          reads_taken = 0;

  always @(posedge clk_i) begin
    if (rd_req_valid && rd_req_ready) begin
      read_queue.push_back(rd_req);
      read_beats.push_back(0);
      reads_taken++;
      checks++;
      if ((int'(rd_req.len) + 1) * BeatBytes > 4096) begin
        errors++;
        $error("read of %0d beats is over 4 KiB", int'(rd_req.len) + 1);
      end
    end
    if (rst_ni && (rd_drop != '0)) begin
      drop_pulses++;
      for (int index = 0; index < NumContexts; index++) begin
        if (rd_drop[index]) drop_ctx = ctx_t'(index);
      end
      if (!$onehot(rd_drop)) begin
        errors++;
        $error("drop pulse for several contexts at once");
      end
    end
    if (rd_rsp_valid && rd_rsp_ready) begin
      rd_rsp_valid <= 1'b0;
    end
    rd_req_ready <= !port_stall && (read_steady || ($urandom_range(3, 0) != 0));
    if ((!rd_rsp_valid || rd_rsp_ready) && (read_queue.size() != 0) && !read_hold &&
        (read_steady || ($urandom_range(4, 0) != 0))) begin
      mem_rd_rsp_t beat;
      int          pick;

      // Responses return in order within a context and in any order across contexts
      pick = 0;
      if (read_mix && read_turn) begin
        for (int index = 1; index < read_queue.size(); index++) begin
          if (read_queue[index].ctx != read_queue[0].ctx) begin
            pick = index;
            break;
          end
        end
      end
      read_turn = !read_turn;

      beat = '0;
      beat.ctx = read_queue[pick].ctx;
      beat.tag = read_queue[pick].tag;
      for (int index = 0; index < BeatBytes; index++) begin
        beat.data[8*index+:8] = read_byte(read_queue[pick].addr +
                                          32'(BeatBytes * read_beats[pick] + index));
      end
      beat.last = (read_beats[pick] == int'(read_queue[pick].len));
      rd_rsp <= beat;
      rd_rsp_valid <= 1'b1;
      if (beat.last) begin
        read_queue.delete(pick);
        read_beats.delete(pick);
      end else begin
        read_beats[pick]++;
      end
    end
  end

  // Write room: taken away at random by an accepted request and given back
  // after a random wait, or held off for a context
  bit [NumContexts-1:0] room_hold = '0;
  int                   room_wait[NumContexts];

  always @(posedge clk_i) begin
    for (int context_index = 0; context_index < NumContexts; context_index++) begin
      if (room_hold[context_index]) begin
        wr_room[context_index] <= 1'b0;
      end else if (!wr_room[context_index]) begin
        if (room_wait[context_index] == 0) begin
          wr_room[context_index] <= 1'b1;
        end else begin
          room_wait[context_index]--;
        end
      end
    end
    if (rst_ni && wr_req_valid && !wr_room[wr_req.ctx]) begin
      $error("write request of context %0d without room", wr_req.ctx);
      errors++;
    end
    if (wr_req_valid && wr_req_ready && ($urandom_range(2, 0) == 0)) begin
      wr_room[wr_req.ctx] <= 1'b0;
      room_wait[wr_req.ctx] = $urandom_range(40, 0);
    end
  end

  // Write responder: bytes under the strobes, one response per request
  mem_wr_req_t write_queue[$];
  int          write_beat = 0;
  int          response_delay[$];
  ctx_t        response_ctx[$];
  int          cycle = 0;

  always @(posedge clk_i) begin
    cycle++;
    wr_req_ready <= ($urandom_range(3, 0) != 0);
    wr_dat_ready <= ($urandom_range(5, 0) != 0);
    if (wr_req_valid && wr_req_ready) begin
      write_queue.push_back(wr_req);
      if (wr_req.exempt !== save_expected) begin
        $error("write request at %h has exempt %b", wr_req.addr, wr_req.exempt);
        errors++;
      end
    end
    if (wr_dat_valid && wr_dat_ready) begin
      if (write_queue.size() == 0) begin
        $error("write data without a request");
        errors++;
      end else begin
        for (int index = 0; index < BeatBytes; index++) begin
          logic [31:0] address;
          address = write_queue[0].addr + 32'(BeatBytes * write_beat + index);
          if (wr_dat.strb[index]) begin
            if (!((address >= write_low && address < write_high) ||
                  (address >= depth_low && address < depth_high) ||
                  (address >= save_low && address < save_high) ||
                  (address >= other_low && address < other_high) ||
                  (address >= other_depth_low && address < other_depth_high))) begin
              $error("write to %h outside the tile (%h to %h, %h to %h)", address, write_low, write_high,
                   depth_low, depth_high);
              errors++;
            end
            memory[address] = wr_dat.data[8*index+:8];
          end
        end
        if (wr_dat.last != (write_beat == int'(write_queue[0].len))) begin
          $error("last flag wrong at beat %0d of %0d", write_beat, write_queue[0].len);
          errors++;
        end
        if (wr_dat.last) begin
          response_delay.push_back(cycle + $urandom_range(30, 5));
          response_ctx.push_back(write_queue[0].ctx);
          void'(write_queue.pop_front());
          write_beat = 0;
        end else begin
          write_beat++;
        end
      end
    end
    wr_rsp_valid <= 1'b0;
    if ((response_delay.size() != 0) && (response_delay[0] <= cycle)) begin
      void'(response_delay.pop_front());
      wr_rsp_valid <= 1'b1;
      wr_rsp.ctx <= response_ctx.pop_front();
      wr_rsp.err <= 1'b0;
    end
  end

  // JOBS
  typedef struct {
    tile_job_t job;
    int        bytes;
    int        rows;        // rows of the job inside the render area
    int        cols;
    int        first_row;   // tile row of the job's first row
    logic [31:0] row_start; // address of the job's first row
    logic [31:0] depth_tile;
    word_t     color[NumLanes][WordsPerLane];
    word_t     depth[NumLanes][WordsPerLane];
    bit        flag[2][NumLanes][WordsPerLane];  // clear flags, color then depth
  } job_model_t;

  job_model_t jobs[TotalJobs];

  function automatic logic [63:0] random_half_pixel();
    logic [63:0] value;
    for (int channel = 0; channel < 4; channel++) begin
      case ($urandom_range(9, 0))
        0: value[16*channel+:16] = {1'($urandom), 5'd0, 10'($urandom)};
        1: value[16*channel+:16] = {1'($urandom), 5'd31, 10'($urandom_range(1, 0))};
        default: value[16*channel+:16] = {1'($urandom), 5'($urandom_range(30, 1)), 10'($urandom)};
      endcase
    end
    return value;
  endfunction

  function automatic logic [63:0] pixel_at(input logic [31:0] address, input int bytes);
    logic [63:0] value;
    value = '0;
    for (int index = 0; index < bytes; index++) begin
      value[8*index+:8] = read_byte(address + 32'(index));
    end
    return value;
  endfunction

  // Plane position of a sample: lane, word and bit offset
  task automatic color_place(input int bytes, input int first_row, input int x, input int y,
                             input int sample, output int lane, output int word, output int offset);
    int linear;
    if (bytes == 8) begin
      linear = 16 * (y - first_row) + x / 2;
      offset = 64 * (4 * (x % 2) + sample);
    end else begin
      linear = 16 * (y / 2) + x / 2;
      offset = 128 * (2 * (y % 2) + x % 2) + 32 * sample;
    end
    lane = linear % NumLanes;
    word = linear / NumLanes;
  endtask

  task automatic build_job(input int index);
    job_model_t model;
    pass_t      pass;
    int         width;
    int         height;
    int         tiles_x;
    int         tiles_y;
    int         tile_rows;
    logic [31:0] region;
    logic [63:0] clear;
    logic [63:0] pattern;

    pass = '0;
    pass.ctx = ctx_t'($urandom_range(NumContexts - 1, 0));
    pass.color_fmt = Formats[(index < 16) ? index % 8 : $urandom_range(7, 0)];
    model.bytes = bytes_of(pass.color_fmt);
    width = ($urandom_range(3, 0) == 0) ? $urandom_range(32, 1) : $urandom_range(150, 1);
    height = ($urandom_range(3, 0) == 0) ? $urandom_range(32, 1) : $urandom_range(150, 1);
    tiles_x = (width + 31) / 32;
    tiles_y = (height + 31) / 32;
    pass.width = 16'(width);
    pass.height = 16'(height);
    pass.tiles_x = 8'(tiles_x);
    pass.tiles_y = 8'(tiles_y);
    region = 32'h0100_0000 + 32'(index) * 32'h0020_0000;
    pass.color_base = region + 32'(32 * model.bytes * $urandom_range(3, 0));
    pass.color_pitch = 32'(32 * model.bytes * (tiles_x + $urandom_range(2, 0)));
    pass.depth_base = region + 32'h0010_0000 + 32'(64 * $urandom_range(15, 0));
    pass.color_load = load_op_e'($urandom_range(2, 0));
    pass.depth_load = load_op_e'($urandom_range(2, 0));
    pass.color_store = ($urandom_range(5, 0) != 0);
    pass.depth_store = ($urandom_range(3, 0) != 0);
    clear = {$urandom, $urandom};
    if (pass.color_fmt == FMT_RGBA16F) begin
      clear = random_half_pixel();
    end
    pass.clear_color = clear;
    pass.clear_depth = depth_t'($urandom);
    pass.clear_stencil = 8'($urandom);

    model.job = '0;
    model.job.slot = slot_t'(index % NumSlots);
    model.job.tx = 8'($urandom_range(tiles_x - 1, 0));
    model.job.ty = 8'($urandom_range(tiles_y - 1, 0));
    model.job.half = (pass.color_fmt == FMT_RGBA16F) && ($urandom_range(1, 0) == 1);
    model.job.index = 16'($urandom);
    model.job.save_base = region + 32'h0019_0000 + 32'(256 * $urandom_range(15, 0));
    model.job.pass = pass;

    tile_rows = height - 32 * model.job.ty;
    tile_rows = (tile_rows > 32) ? 32 : tile_rows;
    model.cols = width - 32 * model.job.tx;
    model.cols = (model.cols > 32) ? 32 : model.cols;
    if (model.bytes == 8) begin
      model.first_row = 16 * model.job.half;
      model.rows = tile_rows - model.first_row;
      model.rows = (model.rows > 16) ? 16 : ((model.rows < 0) ? 0 : model.rows);
    end else begin
      model.first_row = 0;
      model.rows = tile_rows;
    end
    model.row_start = pass.color_base + 32'(32 * model.job.ty + model.first_row) *
        pass.color_pitch + 32'(32 * model.bytes * model.job.tx);
    model.depth_tile = pass.depth_base +
        32'(16384 * (model.job.ty * tiles_x + model.job.tx) + 8192 * model.job.half);

    // Memory of the tile before the job
    for (int y = 0; y < 32; y++) begin
      for (int offset = 0; offset < 32 * model.bytes; offset++) begin
        memory[pass.color_base + 32'(32 * model.job.ty + y) * pass.color_pitch +
               32'(32 * model.bytes * model.job.tx + offset)] = 8'($urandom);
      end
    end
    if (pass.color_fmt == FMT_RGBA16F) begin
      for (int y = 0; y < 32; y++) begin
        for (int x = 0; x < 32; x++) begin
          logic [31:0] address;
          logic [63:0] value;
          address = pass.color_base + 32'(32 * model.job.ty + y) * pass.color_pitch +
              32'(8 * (32 * model.job.tx + x));
          value = random_half_pixel();
          for (int part = 0; part < 8; part++) begin
            memory[address+32'(part)] = value[8*part+:8];
          end
        end
      end
    end
    for (int offset = 0; offset < 16384; offset++) begin
      memory[model.depth_tile - 32'(8192 * model.job.half) + 32'(offset)] = 8'($urandom);
    end

    // Bank after the prepare
    case (model.bytes)
      1: pattern = {2{24'd0, clear[7:0]}};
      2: pattern = {2{16'd0, clear[15:0]}};
      4: pattern = {2{clear[31:0]}};
      default: pattern = clear;
    endcase
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int word = 0; word < WordsPerLane; word++) begin
        model.color[lane][word] = {(WordBits / 64) {pattern}};
        model.depth[lane][word] = {(WordBits / 32) {pass.clear_stencil, pass.clear_depth}};
        model.flag[0][lane][word] = 1'b1;
        model.flag[1][lane][word] = 1'b1;
      end
    end
    if (pass.color_load == LOAD_LOAD) begin
      for (int y = model.first_row; y < model.first_row + model.rows; y++) begin
        for (int x = 0; x < 32; x++) begin
          logic [63:0] value;
          value = pixel_at(model.row_start + 32'(y - model.first_row) * pass.color_pitch +
                           32'(model.bytes * x), model.bytes);
          for (int sample = 0; sample < 4; sample++) begin
            int lane;
            int word;
            int offset;
            color_place(model.bytes, model.first_row, x, y, sample, lane, word, offset);
            model.flag[0][lane][word] = 1'b0;
            if (model.bytes == 8) begin
              model.color[lane][word][offset+:64] = value;
            end else begin
              model.color[lane][word][offset+:32] = value[31:0];
            end
          end
        end
      end
    end
    if (pass.depth_load == LOAD_LOAD) begin
      int first;
      int last;
      first = (model.bytes == 8) ? 128 * model.job.half : 0;
      last = (model.bytes == 8) ? first + 128 : 256;
      for (int linear = first; linear < last; linear++) begin
        model.flag[1][linear%NumLanes][linear/NumLanes] = 1'b0;
        for (int offset = 0; offset < 64; offset++) begin
          model.depth[linear%NumLanes][linear/NumLanes][8*offset+:8] =
              read_byte(model.depth_tile - 32'(8192 * model.job.half) + 32'(64 * linear + offset));
        end
      end
    end
    jobs[index] = model;
  endtask

  task automatic prepare(input int index);
    prep <= jobs[index].job;
    prep_valid <= 1'b1;
    @(posedge clk_i);
    while (!prep_ready) begin
      @(posedge clk_i);
    end
    prep_valid <= 1'b0;
    while (!(prep_done && prep_done_slot == jobs[index].job.slot)) begin
      @(posedge clk_i);
    end
  endtask

  // Plane reads return the model's word, the clear value where a flag is set
  task automatic check_reads(input int index, input int count);
    for (int read = 0; read < count; read++) begin
      int lane;
      int word;
      bit depth;
      word_t expected;
      lane = $urandom_range(NumLanes - 1, 0);
      word = $urandom_range(WordsPerLane - 1, 0);
      depth = $urandom_range(1, 0);
      if ((jobs[index].bytes == 8) && depth) begin
        word = (128 * jobs[index].job.half + $urandom_range(127, 0)) / NumLanes;
      end
      expected = depth ? jobs[index].depth[lane][word] : jobs[index].color[lane][word];
      if (depth) begin
        zrd_valid[lane] <= 1'b1;
        zrd[lane] <= '{slot: jobs[index].job.slot, word: word_addr_t'(word)};
      end else begin
        crd_valid[lane] <= 1'b1;
        crd[lane] <= '{slot: jobs[index].job.slot, word: word_addr_t'(word)};
      end
      @(posedge clk_i);
      zrd_valid <= '0;
      crd_valid <= '0;
      repeat (PlaneRdLatency - 1) @(posedge clk_i);
      #1;
      checks++;
      if ((depth ? zrd_data[lane] : crd_data[lane]) !== expected) begin
        $error("job %0d: %s read of lane %0d word %0d differs", index, depth ? "depth" : "color",
               lane, word);
        errors++;
      end
    end
  endtask

  task automatic plane_writes(input int index);
    for (int write = 0; write < WritesPerJob; write++) begin
      int    lane;
      int    word;
      bit    depth;
      word_t data;
      lane = $urandom_range(NumLanes - 1, 0);
      word = $urandom_range(WordsPerLane - 1, 0);
      depth = ($urandom_range(3, 0) == 0);
      for (int part = 0; part < WordBits / 32; part++) begin
        data[32*part+:32] = $urandom;
      end
      if ((jobs[index].bytes == 8) && !depth) begin
        for (int part = 0; part < WordBits / 64; part++) begin
          data[64*part+:64] = random_half_pixel();
        end
      end
      if ((jobs[index].bytes == 8) && depth) begin
        word = (128 * jobs[index].job.half + $urandom_range(127, 0)) / NumLanes;
      end
      jobs[index].flag[depth][lane][word] = 1'b0;
      if (depth) begin
        jobs[index].depth[lane][word] = data;
        zwr[lane] <= '{slot: jobs[index].job.slot, word: word_addr_t'(word), data: data};
      end else begin
        jobs[index].color[lane][word] = data;
        cwr[lane] <= '{slot: jobs[index].job.slot, word: word_addr_t'(word), data: data};
      end

      // Each valid vector is written once a clock. In a process that a clock edge has
      // resumed, Verilator 5.052 keeps the first of two nonblocking writes to one variable in
      // that time step, so a clear and a set in the same clock would lose the write.
      zwr_valid <= depth ? (NumLanes'(1) << lane) : '0;
      cwr_valid <= depth ? '0 : (NumLanes'(1) << lane);
      @(posedge clk_i);
    end
    zwr_valid <= '0;
    cwr_valid <= '0;
  endtask

  task automatic store(input int index);
    store_slot <= jobs[index].job.slot;
    store_ctx <= jobs[index].job.pass.ctx;
    store_discard <= 1'b0;
    store_valid <= 1'b1;
    @(posedge clk_i);
    while (!store_ready) begin
      @(posedge clk_i);
    end
    store_valid <= 1'b0;
  endtask

  task automatic check_memory(input int index);
    job_model_t model;
    pass_t      pass;
    model = jobs[index];
    pass = model.job.pass;
    for (int y = 0; y < 32; y++) begin
      for (int x = 0; x < 32; x++) begin
        logic [31:0] address;
        logic [63:0] expected;
        logic [63:0] seen;
        bit          stored;
        address = pass.color_base + 32'(32 * model.job.ty + y) * pass.color_pitch +
            32'(model.bytes * (32 * model.job.tx + x));
        stored = pass.color_store && (x < model.cols) && (y >= model.first_row) &&
            (y < model.first_row + model.rows);
        if (!stored) begin
          continue;
        end
        begin
          logic [3:0][63:0] samples;
          for (int sample = 0; sample < 4; sample++) begin
            int lane;
            int word;
            int offset;
            color_place(model.bytes, model.first_row, x, y, sample, lane, word, offset);
            samples[sample] = (model.bytes == 8) ? model.color[lane][word][offset+:64] :
                64'(model.color[lane][word][offset+:32]);
          end
          expected = resolve_pixel(samples, pass.color_fmt);
        end
        seen = pixel_at(address, model.bytes);
        expected = (model.bytes == 8) ? expected : expected & ((64'd1 << (8 * model.bytes)) - 1);
        checks++;
        if (seen !== expected) begin
          errors++;
          if (errors < 20) begin
            $error("job %0d %s: pixel (%0d, %0d) is %h, expected %h", index,
                   pass.color_fmt.name(), x, y, seen, expected);
          end
        end
      end
    end
    if (pass.depth_store) begin
      int first;
      int last;
      first = (model.bytes == 8) ? 128 * model.job.half : 0;
      last = (model.bytes == 8) ? first + 128 : 256;
      for (int linear = first; linear < last; linear++) begin
        for (int offset = 0; offset < 64; offset++) begin
          logic [31:0] address;
          address = model.depth_tile - 32'(8192 * model.job.half) + 32'(64 * linear + offset);
          checks++;
          if (read_byte(address) !== model.depth[linear%NumLanes][linear/NumLanes][8*offset+:8]) begin
            errors++;
            if (errors < 20) begin
              $error("job %0d: depth byte %0d of quad %0d differs", index, offset, linear);
            end
          end
        end
      end
    end
  endtask

  // Bytes the store of a job may write
  task automatic open_window(input int index);
    job_model_t model;
    model = jobs[index];
    write_low = model.row_start;
    write_high = model.row_start + 32'(model.rows) * model.job.pass.color_pitch;
    depth_low = model.depth_tile;
    depth_high = model.depth_tile + ((model.bytes == 8) ? 32'd8192 : 32'd16384);
  endtask

  // STORE ACKNOWLEDGES
  int   acked = 0;
  ctx_t acked_ctx[$];

  always @(posedge clk_i) begin
    if (store_acked) begin
      acked++;
      acked_ctx.push_back(store_acked_ctx);
    end
  end

  // PREPARE AND HIZ MONITORS
  typedef struct packed {
    slot_t  slot;
    depth_t z;
  } hiz_clear_t;

  hiz_set_t   hiz_sets[$];
  hiz_clear_t hiz_clears[$];
  int         done_count[NumSlots];

  always @(posedge clk_i) begin
    if (rst_ni && hiz_set_valid) begin
      hiz_sets.push_back(hiz_set);
    end
    if (rst_ni && hiz_clr_valid) begin
      hiz_clears.push_back('{slot: hiz_clr_slot, z: hiz_clr_z});
    end
    if (rst_ni && prep_done) begin
      done_count[prep_done_slot]++;
    end
  end

  // Every word of both planes reads as the model says
  task automatic check_all_reads(input int index, input string what);
    for (int word = 0; word < WordsPerLane; word++) begin
      for (int depth = 0; depth < 2; depth++) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (depth == 1) begin
            zrd_valid[lane] <= 1'b1;
            zrd[lane] <= '{slot: jobs[index].job.slot, word: word_addr_t'(word)};
          end else begin
            crd_valid[lane] <= 1'b1;
            crd[lane] <= '{slot: jobs[index].job.slot, word: word_addr_t'(word)};
          end
        end
        @(posedge clk_i);
        zrd_valid <= '0;
        crd_valid <= '0;
        repeat (PlaneRdLatency - 1) @(posedge clk_i);
        #1;
        for (int lane = 0; lane < NumLanes; lane++) begin
          word_t expected;
          word_t seen;
          expected = depth ? jobs[index].depth[lane][word] : jobs[index].color[lane][word];
          seen = depth ? zrd_data[lane] : crd_data[lane];
          checks++;
          if (seen !== expected) begin
            errors++;
            if (errors < 20) begin
              $error("job %0d %s: %s lane %0d word %0d differs", index, what,
                     depth ? "depth" : "color", lane, word);
            end
          end
        end
      end
    end
  endtask

  // SAVE AND RESTORE
  function automatic logic [31:0] read_long(input logic [31:0] address);
    return {read_byte(address + 3), read_byte(address + 2), read_byte(address + 1),
            read_byte(address)};
  endfunction

  task automatic save(input int index, input resume_t resume);
    save_low = jobs[index].job.save_base;
    save_high = jobs[index].job.save_base + SaveAreaBytes;
    write_low = '0;
    write_high = '0;
    depth_low = '0;
    depth_high = '0;
    save_expected = 1'b1;
    store_slot <= jobs[index].job.slot;
    store_ctx <= jobs[index].job.pass.ctx;
    store_discard <= 1'b0;
    store_save <= 1'b1;
    store_resume <= resume;
    store_valid <= 1'b1;
    @(posedge clk_i);
    while (!store_ready) begin
      @(posedge clk_i);
    end
    store_valid <= 1'b0;
    store_save <= 1'b0;
  endtask

  // Save area layout: both planes in quad order, then the record
  task automatic check_save_area(input int index, input resume_t resume,
                                 input hiz_bound_t [NumBlocks-1:0] bounds);
    job_model_t  model;
    logic [31:0] base;
    logic [31:0] record[64];
    model = jobs[index];
    base = model.job.save_base;
    for (int linear = 0; linear < 256; linear++) begin
      for (int offset = 0; offset < 64; offset++) begin
        for (int depth = 0; depth < 2; depth++) begin
          logic [7:0] expected;
          expected = depth ? model.depth[linear%NumLanes][linear/NumLanes][8*offset+:8] :
              model.color[linear%NumLanes][linear/NumLanes][8*offset+:8];
          checks++;
          if (read_byte(base + 32'(16384 * depth + 64 * linear + offset)) !== expected) begin
            errors++;
            if (errors < 20) begin
              $error("job %0d save: %s byte %0d of word %0d differs", index,
                     depth ? "depth" : "color", offset, linear);
            end
          end
        end
      end
    end
    for (int word = 0; word < 64; word++) begin
      record[word] = 32'd0;
    end
    record[0] = {15'd0, (model.bytes == 8) && model.job.half, model.job.index};
    record[1] = 32'(resume.rec);
    record[2] = 32'(resume.block);
    record[3] = 32'(resume.state);
    for (int depth = 0; depth < 2; depth++) begin
      for (int linear = 0; linear < 256; linear++) begin
        record[8+8*depth+linear/32][linear%32] = model.flag[depth][linear%NumLanes][linear/NumLanes];
      end
    end
    for (int block = 0; block < NumBlocks; block++) begin
      record[24+2*block] = 32'(bounds[block].zmin);
      record[25+2*block] = 32'(bounds[block].zmax);
    end
    for (int word = 0; word < 64; word++) begin
      checks++;
      if (read_long(base + 32768 + 32'(4 * word)) !== record[word]) begin
        errors++;
        $error("job %0d save: record word %0d is %h, expected %h", index, word,
               read_long(base + 32768 + 32'(4 * word)), record[word]);
      end
    end
  endtask

  // Words whose flag is set are overwritten in the save area, so that only a
  // restore that takes the flags from the record rebuilds the bank.
  task automatic spoil_flagged_words(input int index);
    for (int depth = 0; depth < 2; depth++) begin
      for (int linear = 0; linear < 256; linear++) begin
        if (jobs[index].flag[depth][linear%NumLanes][linear/NumLanes]) begin
          for (int offset = 0; offset < 64; offset++) begin
            memory[jobs[index].job.save_base + 32'(16384 * depth + 64 * linear + offset)] =
                8'($urandom);
          end
        end
      end
    end
  endtask

  task automatic check_hiz_sets(input int index, input string what,
                                input hiz_bound_t [NumBlocks-1:0] bounds, input bit [NumBlocks-1:0] blocks);
    bit [NumBlocks-1:0] seen;
    seen = '0;
    while (hiz_sets.size() != 0) begin
      hiz_set_t set;
      set = hiz_sets.pop_front();
      checks++;
      if ((set.slot != jobs[index].job.slot) || !blocks[set.block] || seen[set.block] ||
          (set.zmin !== bounds[set.block].zmin) || (set.zmax !== bounds[set.block].zmax)) begin
        errors++;
        $error("job %0d %s: HiZ set of slot %0d block %0d (%h, %h) unexpected", index, what,
               set.slot, set.block, set.zmin, set.zmax);
      end
      seen[set.block] = 1'b1;
    end
    checks++;
    if (seen != blocks) begin
      errors++;
      $error("job %0d %s: HiZ sets for blocks %b, expected %b", index, what, seen, blocks);
    end
  endtask

  // Bounds of the loaded depth of a job, by block
  task automatic loaded_bounds(input int index, output hiz_bound_t [NumBlocks-1:0] bounds,
                               output bit [NumBlocks-1:0] blocks);
    int first;
    int last;
    blocks = '0;
    for (int block = 0; block < NumBlocks; block++) begin
      bounds[block].zmin = '1;
      bounds[block].zmax = '0;
    end
    if (jobs[index].job.pass.depth_load != LOAD_LOAD) begin
      return;
    end
    first = (jobs[index].bytes == 8) ? 128 * jobs[index].job.half : 0;
    last = (jobs[index].bytes == 8) ? first + 128 : 256;
    for (int linear = first; linear < last; linear++) begin
      int block;
      block = 4 * (linear / 64) + (linear % 16) / 4;
      blocks[block] = 1'b1;
      for (int sample = 0; sample < 16; sample++) begin
        depth_t value;
        value = jobs[index].depth[linear%NumLanes][linear/NumLanes][32*sample+:24];
        if (value < bounds[block].zmin) bounds[block].zmin = value;
        if (value > bounds[block].zmax) bounds[block].zmax = value;
      end
    end
  endtask

  // Sets of one job's slot, leaving the other slot's sets queued
  task automatic check_slot_sets(input int index, input string what,
                                 input hiz_bound_t [NumBlocks-1:0] bounds,
                                 input bit [NumBlocks-1:0] blocks);
    hiz_set_t own[$];
    hiz_set_t others[$];
    foreach (hiz_sets[position]) begin
      if (hiz_sets[position].slot == jobs[index].job.slot) begin
        own.push_back(hiz_sets[position]);
      end else begin
        others.push_back(hiz_sets[position]);
      end
    end
    hiz_sets = own;
    check_hiz_sets(index, what, bounds, blocks);
    hiz_sets = others;
  endtask

  // Exactly one clear of the job's slot with its clear depth, or none after a depth load
  task automatic check_slot_clear(input int index, input string what);
    int count;
    int expected;
    count = 0;
    expected = (jobs[index].job.pass.depth_load != LOAD_LOAD) && !jobs[index].job.restore;
    foreach (hiz_clears[position]) begin
      if (hiz_clears[position].slot != jobs[index].job.slot) begin
        continue;
      end
      count++;
      checks++;
      if (hiz_clears[position].z !== jobs[index].job.pass.clear_depth) begin
        errors++;
        $error("job %0d %s: HiZ clear of slot %0d to %h, expected %h", index, what,
               jobs[index].job.slot, hiz_clears[position].z, jobs[index].job.pass.clear_depth);
      end
    end
    checks++;
    if (count != expected) begin
      errors++;
      $error("job %0d %s: %0d HiZ clears of slot %0d, expected %0d", index, what, count,
             jobs[index].job.slot, expected);
    end
  endtask

  // A prepare that does not wait for its done. The valid is cleared after the clock edge, so
  // that an offer right after it does not write it twice in the edge's time step.
  task automatic offer(input int index);
    prep <= jobs[index].job;
    prep_valid <= 1'b1;
    @(posedge clk_i);
    while (!prep_ready) begin
      @(posedge clk_i);
    end
    #1;
    prep_valid = 1'b0;
  endtask

  task automatic drop_slot(input slot_t slot);
    #1;
    prep_drop = 1'b1;
    prep_drop_slot = slot;
    @(posedge clk_i);
    #1;
    prep_drop = 1'b0;
  endtask

  // Discarding store, acknowledged once for the slot's context
  task automatic release_slot(input slot_t slot, input ctx_t ctx, input string what);
    int base;
    base = acked;
    acked_ctx.delete();
    store_slot <= slot;
    store_ctx <= ctx;
    store_discard <= 1'b1;
    store_valid <= 1'b1;
    @(posedge clk_i);
    while (!store_ready) begin
      @(posedge clk_i);
    end
    store_valid <= 1'b0;
    store_discard <= 1'b0;
    while (acked == base) begin
      @(posedge clk_i);
    end
    checks++;
    if (acked_ctx[0] != ctx) begin
      errors++;
      $error("%s: release of slot %0d acknowledged for ctx %0d, not ctx %0d", what, slot,
             acked_ctx[0], ctx);
    end
  endtask

  // Prepare, plane writes and save of a job, then its flagged words spoiled for a restore
  task automatic save_and_spoil(input int index, output hiz_bound_t [NumBlocks-1:0] bounds);
    resume_t resume;
    int      base;
    prepare(index);
    plane_writes(index);
    for (int block = 0; block < NumBlocks; block++) begin
      depth_t low;
      depth_t high;
      low = depth_t'($urandom);
      high = depth_t'($urandom);
      bounds[block].zmin = (low < high) ? low : high;
      bounds[block].zmax = (low < high) ? high : low;
    end
    hiz_bounds[jobs[index].job.slot] = bounds;
    resume.rec = 16'($urandom);
    resume.block = block_t'($urandom);
    resume.state = 8'($urandom);
    base = acked;
    save(index, resume);
    while (acked != base + 1) begin
      @(posedge clk_i);
    end
    save_expected = 1'b0;
    save_low = '0;
    save_high = '0;
    check_save_area(index, resume, bounds);
    hiz_bounds[jobs[index].job.slot] = '0;
    spoil_flagged_words(index);
  endtask

  // Store of a prepared job and a check of its tile in memory
  task automatic store_and_check(input int index);
    int base;
    base = acked;
    open_window(index);
    store(index);
    while (acked != base + 1) begin
      @(posedge clk_i);
    end
    check_memory(index);
  endtask

  task automatic wait_done(input int dones[NumSlots], input int limit, input string what);
    int waited;
    waited = 0;
    while (((done_count[0] == dones[0]) || (done_count[1] == dones[1])) && (waited < limit)) begin
      @(posedge clk_i);
      waited++;
    end
    repeat (20) @(posedge clk_i);
    checks++;
    if ((done_count[0] != dones[0] + 1) || (done_count[1] != dones[1] + 1)) begin
      errors++;
      $error("%s: %0d and %0d prepare done pulses of slots 0 and 1, expected one each", what,
             done_count[0] - dones[0], done_count[1] - dones[1]);
    end
  endtask

  // A job that loads color or depth, or one that loads neither
  task automatic build_loading_job(input int index);
    do begin
      build_job(index);
    end while ((jobs[index].job.pass.color_load != LOAD_LOAD) &&
               (jobs[index].job.pass.depth_load != LOAD_LOAD));
  endtask

  task automatic build_clearing_job(input int index);
    do begin
      build_job(index);
    end while ((jobs[index].job.pass.color_load == LOAD_LOAD) ||
               (jobs[index].job.pass.depth_load == LOAD_LOAD));
  endtask

  // One read drop pulse since pulses_before, for the dropped job's context
  task automatic check_drop_pulse(input int pulses_before, input ctx_t ctx, input string what);
    checks++;
    if ((drop_pulses != pulses_before + 1) || (drop_ctx != ctx)) begin
      errors++;
      $error("%s: %0d read drop pulses, the last for context %0d, expected one for %0d", what,
             drop_pulses - pulses_before, drop_ctx, ctx);
    end
  endtask

  // RUN
  // The next job's prepare overlaps the store of the previous one, in the other slot.
  initial begin
    write_low = '0;
    write_high = '0;
    depth_low = '0;
    depth_high = '0;
    save_low = '0;
    save_high = '0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);

    build_job(0);
    prepare(0);
    check_reads(0, 8);
    plane_writes(0);
    check_reads(0, 8);
    for (int index = 0; index < NumJobs; index++) begin
      open_window(index);
      store(index);
      if (index + 1 < NumJobs) begin
        build_job(index + 1);
        prepare(index + 1);
      end
      while (acked != index + 1) begin
        @(posedge clk_i);
      end
      $display("job %0d: %s half %0d, %0d rows from %0d, %0d columns", index,
             jobs[index].job.pass.color_fmt.name(), jobs[index].job.half, jobs[index].rows,
             jobs[index].first_row, jobs[index].cols);
      check_memory(index);
      if (index + 1 < NumJobs) begin
        check_reads(index + 1, 8);
        plane_writes(index + 1);
        check_reads(index + 1, 8);
      end
    end

    // Save and restore
    // The restore goes to a random slot while the HiZ bounds of the saved
    // slot have changed, and the restored bank is then stored.
    for (int test = 0; test < NumSaves; test++) begin
      int                         index;
      hiz_bound_t [NumBlocks-1:0] bounds;
      index = NumJobs + test;
      build_job(index);
      save_and_spoil(index, bounds);

      jobs[index].job.slot = slot_t'($urandom_range(NumSlots - 1, 0));
      jobs[index].job.restore = 1'b1;
      #1;
      hiz_sets.delete();
      prepare(index);
      repeat (2) @(posedge clk_i);
      check_hiz_sets(index, "restore", bounds, '1);
      check_all_reads(index, "restore");
      $display("save %0d: %s half %0d restored to slot %0d", test,
               jobs[index].job.pass.color_fmt.name(), jobs[index].job.half, jobs[index].job.slot);

      plane_writes(index);
      open_window(index);
      store(index);
      while (acked != NumJobs + test * 2 + 2) begin
        @(posedge clk_i);
      end
      check_memory(index);
    end

    // Drops
    // The first job of a pair loads both planes (or restores) and is dropped
    // while its reads return. The second job takes the same slot in the next
    // clock and must see none of the first job's beats.
    for (int test = 0; test < NumDrops; test++) begin
      int                         first;
      int                         second;
      int                         delay;
      int                         done_before;
      int                         pulses_before;
      slot_t                      slot;
      hiz_bound_t [NumBlocks-1:0] bounds;
      bit         [NumBlocks-1:0] blocks;
      first = NumJobs + NumSaves + 2 * test;
      second = first + 1;
      build_job(first);
      build_job(second);
      slot = slot_t'($urandom_range(NumSlots - 1, 0));
      jobs[first].job.slot = slot;
      jobs[second].job.slot = slot;
      jobs[first].job.pass.color_load = LOAD_LOAD;
      jobs[first].job.pass.depth_load = LOAD_LOAD;
      jobs[first].job.restore = (test % 3 == 2);
      delay = (test % 4 == 0) ? $urandom_range(6, 1) : $urandom_range(300, 5);

      prep <= jobs[first].job;
      prep_valid <= 1'b1;
      @(posedge clk_i);
      while (!prep_ready) begin
        @(posedge clk_i);
      end
      prep_valid <= 1'b0;
      repeat (delay) @(posedge clk_i);
      #1;
      hiz_sets.delete();
      pulses_before = drop_pulses;
      prep_drop = 1'b1;
      prep_drop_slot = slot;
      @(posedge clk_i);
      #1;
      prep_drop = 1'b0;
      done_before = done_count[slot];
      checks++;
      if (!prep_ready) begin
        errors++;
        $error("drop %0d: no prepare taken in the clock after the drop", test);
      end
      prep = jobs[second].job;
      prep_valid = 1'b1;
      @(posedge clk_i);
      while (!prep_ready) begin
        @(posedge clk_i);
      end
      #1;
      prep_valid = 1'b0;
      while (done_count[slot] == done_before) begin
        @(posedge clk_i);
      end
      repeat (200) @(posedge clk_i);
      checks++;
      if (done_count[slot] != done_before + 1) begin
        errors++;
        $error("drop %0d: %0d prepare done pulses after the drop, expected 1", test,
               done_count[slot] - done_before);
      end
      check_drop_pulse(pulses_before, jobs[first].job.pass.ctx, $sformatf("drop %0d", test));
      loaded_bounds(second, bounds, blocks);
      check_hiz_sets(second, "after a drop", bounds, blocks);
      check_all_reads(second, "after a drop");
      $display("drop %0d: after %0d clocks, slot %0d, %s then %s", test, delay, slot,
               jobs[first].job.restore ? "restore" : "load", jobs[second].job.pass.color_fmt.name());

      open_window(second);
      store(second);
      while (acked != NumJobs + 2 * NumSaves + test + 1) begin
        @(posedge clk_i);
      end
      check_memory(second);
    end

    // Two stores at once
    // In the first round the first context gets no write room, and the other
    // slot's store must still complete. The first store completes once the
    // room returns. In the second round both stores belong to one context, so
    // the room taken by one engine's request holds the other engine back.
    for (int round = 0; round < 2; round++) begin
      int first;
      int second;
      int base;
      int waited;
      first = NumJobs + NumSaves + 2 * NumDrops + 2 * round;
      second = first + 1;
      build_job(first);
      build_job(second);
      jobs[first].job.slot = 0;
      jobs[second].job.slot = 1;
      jobs[second].job.pass.ctx = jobs[first].job.pass.ctx ^ ctx_t'(round == 0);
      for (int index = first; index <= second; index++) begin
        jobs[index].job.pass.color_store = 1'b1;
        jobs[index].job.pass.depth_store = 1'b1;
      end
      prepare(first);
      prepare(second);
      plane_writes(first);
      plane_writes(second);
      base = acked;
      acked_ctx.delete();
      room_hold[jobs[first].job.pass.ctx] = (round == 0);
      repeat (2) @(posedge clk_i);
      open_window(first);
      other_low = jobs[second].row_start;
      other_high = jobs[second].row_start + 32'(jobs[second].rows) * jobs[second].job.pass.color_pitch;
      other_depth_low = jobs[second].depth_tile;
      other_depth_high = jobs[second].depth_tile + ((jobs[second].bytes == 8) ? 32'd8192 : 32'd16384);
      store(first);
      store(second);
      waited = 0;
      while ((acked != base + 1) && (waited < 20000)) begin
        @(posedge clk_i);
        waited++;
      end
      checks++;
      if ((acked != base + 1) || (acked_ctx[0] != jobs[second].job.pass.ctx)) begin
        errors++;
        $error("round %0d: store beside a context without room: %0d acknowledges after %0d clocks",
               round, acked - base, waited);
      end
      while (acked < base + 1 + round) begin
        @(posedge clk_i);
      end
      check_memory(second);
      room_hold = '0;
      while (acked != base + 2) begin
        @(posedge clk_i);
      end
      check_memory(first);
      $display("two stores, round %0d: %s and %s, first acknowledge after %0d clocks", round,
               jobs[first].job.pass.color_fmt.name(), jobs[second].job.pass.color_fmt.name(), waited);
    end

    // Release of an unprepared slot
    // Slot 1 was last prepared for the second job of the round above. A
    // discarding store of another context's tile, which skipped its
    // preparation, is acknowledged once and names that other context.
    begin
      int   base;
      ctx_t other;
      other = jobs[NumJobs + NumSaves + 2 * NumDrops + 3].job.pass.ctx ^ ctx_t'(1);
      base = acked;
      acked_ctx.delete();
      store_slot <= slot_t'(1);
      store_ctx <= other;
      store_discard <= 1'b1;
      store_valid <= 1'b1;
      @(posedge clk_i);
      while (!store_ready) begin
        @(posedge clk_i);
      end
      store_valid <= 1'b0;
      store_discard <= 1'b0;
      repeat (200) @(posedge clk_i);
      checks++;
      if ((acked != base + 1) || (acked_ctx[0] != other)) begin
        errors++;
        $error("release of an unprepared slot: %0d acknowledges, first for ctx %0d, not ctx %0d",
               acked - base, (acked > base) ? int'(acked_ctx[0]) : -1, other);
      end
      $display("release of an unprepared slot: store given ctx %0d", other);
    end

    // Halt during loads
    // A halted context's tile is never dropped. The scheduler releases its
    // slot with a discarding store once the preparation is done, so done must
    // wait for every load beat, however late. The next job, of another
    // context, then takes the slot and must see none of the halted job's data.
    write_low = '0;
    write_high = '0;
    depth_low = '0;
    depth_high = '0;
    other_low = '0;
    other_high = '0;
    other_depth_low = '0;
    other_depth_high = '0;
    for (int round = 0; round < NumHalts; round++) begin
      int                         halted;
      int                         next;
      int                         hold;
      int                         done_before;
      int                         taken_before;
      bit                         early;
      slot_t                      slot;
      hiz_bound_t [NumBlocks-1:0] bounds;
      bit         [NumBlocks-1:0] blocks;
      halted = NumJobs + NumSaves + 2 * NumDrops + 4 + 2 * round;
      next = halted + 1;
      build_job(halted);
      build_loading_job(next);
      slot = slot_t'(round % NumSlots);
      jobs[halted].job.slot = slot;
      jobs[next].job.slot = slot;
      jobs[halted].job.pass.color_load = LOAD_LOAD;
      jobs[halted].job.pass.depth_load = LOAD_LOAD;
      jobs[next].job.pass.ctx = jobs[halted].job.pass.ctx ^ ctx_t'(1);
      hold = (round % 2 == 0) ? $urandom_range(40, 1) : $urandom_range(600, 100);

      // Loads of the halted job, with their beats held
      read_hold = 1'b1;
      done_before = done_count[slot];
      taken_before = reads_taken;
      prep <= jobs[halted].job;
      prep_valid <= 1'b1;
      @(posedge clk_i);
      while (!prep_ready) begin
        @(posedge clk_i);
      end
      prep_valid <= 1'b0;
      while (reads_taken == taken_before) begin
        @(posedge clk_i);
      end
      repeat (hold) @(posedge clk_i);
      early = (done_count[slot] != done_before);
      read_hold = 1'b0;
      while (done_count[slot] == done_before) begin
        @(posedge clk_i);
      end
      checks++;
      if (early) begin
        errors++;
        $error("halt %0d: prepare done with load beats still held", round);
      end

      // Release without a store
      release_slot(slot, jobs[halted].job.pass.ctx, $sformatf("halt %0d", round));

      // Next job of another context on the slot
      hiz_sets.delete();
      prepare(next);
      repeat (2) @(posedge clk_i);
      loaded_bounds(next, bounds, blocks);
      check_hiz_sets(next, "after a halt", bounds, blocks);
      check_all_reads(next, "after a halt");
      $display("halt %0d: beats held %0d clocks in slot %0d, then ctx %0d %s", round, hold, slot,
               jobs[next].job.pass.ctx, jobs[next].job.pass.color_fmt.name());

      plane_writes(next);
      store_and_check(next);
    end

    // Both slots at once
    // Two restores of different contexts read with their beats interleaved, so
    // that both engines send bounds in the same clocks and one of them waits.
    begin
      int                         first;
      int                         second;
      int                         dones[NumSlots];
      hiz_bound_t [NumBlocks-1:0] first_bounds;
      hiz_bound_t [NumBlocks-1:0] second_bounds;
      first = NumJobs + NumSaves + 2 * NumDrops + 4 + 2 * NumHalts;
      second = first + 1;
      build_job(first);
      build_job(second);
      jobs[first].job.slot = 0;
      jobs[second].job.slot = 1;
      jobs[second].job.pass.ctx = jobs[first].job.pass.ctx ^ ctx_t'(1);
      save_and_spoil(first, first_bounds);
      save_and_spoil(second, second_bounds);

      jobs[first].job.slot = 1;
      jobs[second].job.slot = 0;
      jobs[first].job.restore = 1'b1;
      jobs[second].job.restore = 1'b1;
      dones = done_count;
      #1;
      hiz_sets.delete();
      read_steady = 1'b1;
      read_mix = 1'b1;
      offer(first);
      offer(second);
      wait_done(dones, 20000, "two restores");
      read_mix = 1'b0;
      read_steady = 1'b0;
      check_slot_sets(first, "restore beside another", first_bounds, '1);
      check_slot_sets(second, "restore beside another", second_bounds, '1);
      check_all_reads(first, "restore beside another");
      check_all_reads(second, "restore beside another");
      store_and_check(first);
      store_and_check(second);
      $display("two restores: %s to slot 1 and %s to slot 0", jobs[first].job.pass.color_fmt.name(),
               jobs[second].job.pass.color_fmt.name());
    end

    // A drop of one slot while the other slot's read waits at the port. The
    // drop's read pulse must follow once the port takes that read, and the
    // job that then takes the dropped slot must see only its own data.
    begin
      int                         first;
      int                         dropped;
      int                         next;
      int                         pulses_before;
      int                         dones[NumSlots];
      hiz_bound_t [NumBlocks-1:0] bounds;
      bit         [NumBlocks-1:0] blocks;
      first = NumJobs + NumSaves + 2 * NumDrops + 4 + 2 * NumHalts + 2;
      dropped = first + 1;
      next = first + 2;
      build_loading_job(first);
      build_job(dropped);
      build_loading_job(next);
      jobs[first].job.slot = 0;
      jobs[dropped].job.slot = 1;
      jobs[next].job.slot = 1;
      jobs[dropped].job.pass.ctx = jobs[first].job.pass.ctx ^ ctx_t'(1);
      jobs[dropped].job.pass.color_load = LOAD_LOAD;
      jobs[dropped].job.pass.depth_load = LOAD_LOAD;

      dones = done_count;
      pulses_before = drop_pulses;
      #1;
      hiz_sets.delete();
      hiz_clears.delete();
      read_steady = 1'b1;
      port_stall = 1'b1;
      offer(first);
      while (!rd_req_valid) begin
        @(posedge clk_i);
      end
      offer(dropped);
      repeat (8) @(posedge clk_i);
      drop_slot(1);
      repeat (4) @(posedge clk_i);
      #1;
      port_stall = 1'b0;
      offer(next);
      wait_done(dones, 20000, "drop beside a waiting read");
      repeat (200) @(posedge clk_i);
      read_steady = 1'b0;
      check_drop_pulse(pulses_before, jobs[dropped].job.pass.ctx, "drop beside a waiting read");
      loaded_bounds(first, bounds, blocks);
      check_slot_sets(first, "beside a drop", bounds, blocks);
      loaded_bounds(next, bounds, blocks);
      check_slot_sets(next, "after a drop beside a waiting read", bounds, blocks);
      check_slot_clear(first, "beside a drop");
      check_slot_clear(next, "after a drop beside a waiting read");
      check_all_reads(first, "beside a drop");
      check_all_reads(next, "after a drop beside a waiting read");
      release_slot(0, jobs[first].job.pass.ctx, "drop beside a waiting read");
      release_slot(1, jobs[next].job.pass.ctx, "drop beside a waiting read");
      $display("drop beside a waiting read: slot 1 of ctx %0d dropped beside ctx %0d",
               jobs[dropped].job.pass.ctx, jobs[first].job.pass.ctx);
    end

    // Clears in one clock
    // A read of a dropped job is left waiting at the port, so that the next
    // job of its slot waits in setup. The port is let go at a swept clock
    // after the other slot's job, which lines up both clears and both dones.
    for (int round = 0; round < NumClearRounds; round++) begin
      int dropped;
      int first;
      int second;
      int pulses_before;
      int dones[NumSlots];
      dropped = NumJobs + NumSaves + 2 * NumDrops + 4 + 2 * NumHalts + 5 + 3 * round;
      first = dropped + 1;
      second = dropped + 2;
      build_job(dropped);
      build_clearing_job(first);
      build_clearing_job(second);
      jobs[dropped].job.slot = 0;
      jobs[first].job.slot = 0;
      jobs[second].job.slot = 1;
      jobs[dropped].job.pass.color_load = LOAD_LOAD;
      jobs[dropped].job.pass.depth_load = LOAD_LOAD;

      pulses_before = drop_pulses;
      #1;
      hiz_sets.delete();
      hiz_clears.delete();
      read_steady = 1'b1;
      port_stall = 1'b1;
      offer(dropped);
      while (!rd_req_valid) begin
        @(posedge clk_i);
      end
      repeat (2) @(posedge clk_i);
      drop_slot(0);
      dones = done_count;
      offer(first);
      offer(second);
      repeat (round) @(posedge clk_i);
      #1;
      port_stall = 1'b0;
      wait_done(dones, 2000, "clears in one clock");
      repeat (100) @(posedge clk_i);
      read_steady = 1'b0;
      check_drop_pulse(pulses_before, jobs[dropped].job.pass.ctx, "clears in one clock");
      check_slot_clear(first, "clears in one clock");
      check_slot_clear(second, "clears in one clock");
      check_slot_sets(first, "clears in one clock", '0, '0);
      check_slot_sets(second, "clears in one clock", '0, '0);
      check_all_reads(first, "clears in one clock");
      check_all_reads(second, "clears in one clock");
      release_slot(0, jobs[first].job.pass.ctx, "clears in one clock");
      release_slot(1, jobs[second].job.pass.ctx, "clears in one clock");
      $display("clears in one clock: port let go %0d clocks after the second job", round);
    end

    // Generation wrap
    // Read data is held while one load after another is prepared in a slot
    // and dropped once the port has taken one of its reads. The job after the
    // last drop has the generation of the first dropped one, and must not
    // take that job's beats for its own when the data is let go.
    begin
      int                         dropped;
      int                         last;
      int                         done_before;
      int                         taken_before;
      bit                         early;
      slot_t                      slot;
      hiz_bound_t [NumBlocks-1:0] bounds;
      bit         [NumBlocks-1:0] blocks;
      dropped = TotalJobs - 2;
      last = TotalJobs - 1;
      build_job(dropped);
      // The model of the last job follows its own load operations
      build_loading_job(last);
      slot = slot_t'($urandom_range(NumSlots - 1, 0));
      jobs[dropped].job.slot = slot;
      jobs[last].job.slot = slot;
      jobs[dropped].job.restore = 1'b0;
      jobs[last].job.restore = 1'b0;
      jobs[dropped].job.pass.color_load = LOAD_LOAD;
      jobs[dropped].job.pass.depth_load = LOAD_LOAD;
      read_hold = 1'b1;
      for (int round = 0; round < NumWrapDrops; round++) begin
        taken_before = reads_taken;
        prep <= jobs[dropped].job;
        prep_valid <= 1'b1;
        @(posedge clk_i);
        while (!prep_ready) begin
          @(posedge clk_i);
        end
        prep_valid <= 1'b0;
        while (reads_taken == taken_before) begin
          @(posedge clk_i);
        end
        drop_slot(slot);
      end
      done_before = done_count[slot];
      hiz_sets.delete();
      prep = jobs[last].job;
      prep_valid = 1'b1;
      @(posedge clk_i);
      while (!prep_ready) begin
        @(posedge clk_i);
      end
      #1;
      prep_valid = 1'b0;
      repeat (400) @(posedge clk_i);
      early = (done_count[slot] != done_before);
      read_hold = 1'b0;
      while (done_count[slot] == done_before) begin
        @(posedge clk_i);
      end
      repeat (200) @(posedge clk_i);
      checks++;
      if (early || (done_count[slot] != done_before + 1)) begin
        errors++;
        $error("generation wrap: %0d prepare done pulses, %s the held reads returned",
               done_count[slot] - done_before, early ? "before" : "after");
      end
      loaded_bounds(last, bounds, blocks);
      check_hiz_sets(last, "after a generation wrap", bounds, blocks);
      check_all_reads(last, "after a generation wrap");
      $display("generation wrap: %0d drops of slot %0d with %0d reads held, then %s",
               NumWrapDrops, slot, reads_taken, jobs[last].job.pass.color_fmt.name());
    end

    $display("tb_chr_tile_buf: %0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) begin
      $fatal(1, "tb_chr_tile_buf: FAIL");
    end
    $display("tb_chr_tile_buf: PASS");
    $finish;
  end

  initial begin
    repeat (3_000_000) @(posedge clk_i);
    $fatal(1, "tb_chr_tile_buf: timeout");
  end

endmodule
