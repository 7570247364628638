package cv_sram_tb_pkg;
  import cv_pkg::*;

  // REFERENCE CODEC
  import "DPI-C" function int cv_dpi_check(input bit [ECC_DATA_W-1:0] data);
  import "DPI-C" function int cv_dpi_decode(
    input bit [ECC_CODE_W-1:0] word,
    output bit [ECC_CODE_W-1:0] fixed,
    output int syndrome
  );
  import "DPI-C" function void cv_dpi_interleave(
    input bit [ROW_BITS-1:0] words,
    output bit [ROW_BITS-1:0] row
  );
  import "DPI-C" function void cv_dpi_deinterleave(
    input bit [ROW_BITS-1:0] row,
    output bit [ROW_BITS-1:0] words
  );

  localparam int DECODE_CLEAN = 0;
  localparam int DECODE_CORRECTED = 1;
  localparam int DECODE_UNCORRECTABLE = 2;

  // RAM PROBE REGISTRY
  localparam int MAX_PROBES = 256;
  localparam int PROBE_DATA_W = 1024;

  typedef enum int {
    PROBE_IDLE,
    PROBE_PEEK,
    PROBE_POKE,
    PROBE_FLIP,
    PROBE_FLIP_EVERY_ADDR,
    PROBE_COUNT_NONZERO
  } probe_op_e;

  int probe_count = 0;
  int probe_width[MAX_PROBES];
  longint probe_enables[MAX_PROBES];
  longint probe_writes[MAX_PROBES];
  longint probe_write_time[MAX_PROBES];

  probe_op_e probe_op = PROBE_IDLE;
  int probe_target;
  int probe_addr;
  int probe_bit;
  bit [PROBE_DATA_W-1:0] probe_data;
  int probe_result;

  function automatic int register_probe(int width);
    int id = probe_count;
    probe_width[id] = width;
    probe_count++;
    return id;
  endfunction

  // QUEUE PROBE REGISTRY
  localparam int MAX_QUEUES = 32;

  int queue_count = 0;
  string queue_path[MAX_QUEUES];
  int queue_store_w[MAX_QUEUES];
  int queue_width[MAX_QUEUES];
  int queue_checked_w[MAX_QUEUES];

  // One pending flip request; the probe takes it once its queue holds an entry not yet flipped.
  bit queue_flip_pending = 0;
  int queue_flip_target;
  int queue_flip_bit;

  // One pending pair of flips in one entry. A deep queue takes it in the slot entry next behind
  // the head, and a queue of depth one in its head copies, with both bits in one copy or in two.
  bit queue_pair_pending = 0;
  int queue_pair_target;
  int queue_pair_bit[2];
  int queue_pair_copy[2];
  bit queue_pair_plain = 0;  // depth one: flip unchecked head bits instead of copies
  bit queue_pair_head = 0;  // flip the head of a deeper queue, as of a depth-one slot
  bit [PROBE_DATA_W-1:0] queue_pair_value;  // entry bits before the flips

  function automatic int register_queue(int store_w, int width, int checked_w, string path);
    int id = queue_count;
    queue_store_w[id] = store_w;
    queue_width[id] = width;
    queue_checked_w[id] = checked_w;
    queue_path[id] = path;
    queue_count++;
    return id;
  endfunction

  // CODEWORD HELPERS
  function automatic ecc_word_t encode(logic [ECC_DATA_W-1:0] data);
    ecc_word_t word;
    word.data  = data;
    word.check = ECC_CHECK_W'(cv_dpi_check(data));
    return word;
  endfunction

  function automatic sram_row_t interleave(ecc_word_t [ROW_WORDS-1:0] words);
    bit [ROW_BITS-1:0] row;
    cv_dpi_interleave(words, row);
    return row;
  endfunction

  function automatic void deinterleave(sram_row_t row, output ecc_word_t [ROW_WORDS-1:0] words);
    bit [ROW_BITS-1:0] packed_words;
    cv_dpi_deinterleave(row, packed_words);
    words = packed_words;
  endfunction

  // Syndrome of a pattern of flipped code bits, taken on the zero codeword.
  function automatic logic [ECC_SYND_W-1:0] flip_syndrome(logic [ECC_CODE_W-1:0] flips);
    bit [ECC_CODE_W-1:0] fixed;
    int syndrome;
    void'(cv_dpi_decode(flips, fixed, syndrome));
    return ECC_SYND_W'(syndrome);
  endfunction

  // AXI BURST ADDRESSING
  function automatic longint beat_address(longint start, int len, int size, axi_burst_e burst, int beat);
    longint bytes = longint'(1) << size;
    longint aligned = start & ~(bytes - 1);
    longint wrap_bytes = bytes * (len + 1);
    longint lower = start & ~(wrap_bytes - 1);
    case (burst)
      BURST_FIXED: return start;
      BURST_WRAP: return lower + ((start - lower + beat * bytes) % wrap_bytes);
      default: return beat == 0 ? start : aligned + beat * bytes;
    endcase
  endfunction

  // Byte lanes a beat may carry, as a strobe mask.
  function automatic logic [AXI_STRB_W-1:0] beat_lanes(longint addr, int size);
    longint bytes = longint'(1) << size;
    longint aligned = addr & ~(bytes - 1);
    logic [AXI_STRB_W-1:0] lanes = '0;
    for (longint b = addr; b < aligned + bytes; b++) begin
      lanes[b%AXI_STRB_W] = 1'b1;
    end
    return lanes;
  endfunction

endpackage
