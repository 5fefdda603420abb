// Read tags and burst sizes shared by the request and data paths of the tile preparation.
package chr_tile_buf_load_pkg;

  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned BeatBytes = chr_pkg::AxiDataWidth / 8;
  localparam int unsigned MaxBurst = 4096 / BeatBytes;  // reads are at most 4 KiB
  localparam int unsigned DepthBeats = 16384 / BeatBytes;
  localparam int unsigned DepthChunks = DepthBeats / MaxBurst;
  localparam int unsigned RecordBeats = chr_pkg::SaveRecordBytes / BeatBytes;
  localparam int unsigned RowBeatWidth = $clog2(256 / BeatBytes);
  localparam int unsigned DepthBeatWidth = $clog2(DepthBeats);
  localparam int unsigned ChunkWidth = $clog2(DepthChunks) + 1;  // a restore reads both planes
  localparam int unsigned BeatsPerWord = chr_pkg::WordBits / chr_pkg::AxiDataWidth;
  localparam int unsigned PartWidth = $clog2(BeatsPerWord);
  localparam int unsigned GenWidth = chr_pkg::MemTagWidth - 2 - $bits(chr_pkg::slot_t);

  /* verilator lint_on UNUSEDPARAM */

  typedef logic [GenWidth-1:0] gen_t;

  // Read kinds, carried in the low tag bits
  typedef enum logic [1:0] {
    KIND_COLOR,
    KIND_DEPTH,
    KIND_PLANE,  // restore: raw words of both planes
    KIND_RECORD
  } kind_e;

  typedef struct packed {
    gen_t           gen;
    chr_pkg::slot_t slot;
    kind_e          kind;
  } read_tag_t;

endpackage
