typedef struct {
  int unsigned width;
  bit          coded;
  int unsigned give;
  bit          last;
  int unsigned row;
  int unsigned row_gives;
} block_m;

typedef struct {
  logic [BEAT_BITS-1:0] data;
  bit                   row_end;
  int unsigned          row;
} beat_m;

typedef struct {
  int unsigned raw_start;
  int unsigned beats;
  int unsigned blocks;
  int unsigned row;
} row_m;

beat_m beat_queue[$];
block_m block_queue[$];
row_m row_queue[$];

int unsigned rows_sent = 0;
int unsigned rows_raw = 0;
int unsigned rows_partly_raw = 0;
int unsigned rows_last_raw = 0;
int unsigned rows_coded = 0;
int unsigned beats_expected = 0;
int unsigned gives_expected = 0;
int unsigned widths_seen[17];

// expected blocks, beats and table entry of one row, from the bit-exact model's encoder
function automatic void model_row(int unsigned row, ref int unsigned codes[$]);
  logic        [         15:0] row_codes  [];
  logic        [BEAT_BITS-1:0] beats      [];
  int                          widths     [];
  int                          ends       [];
  int                          length;
  int                          raw_start;
  int unsigned                 row_blocks;
  int unsigned                 held;
  beat_m                       beat;
  row_m                        summary;

  row_codes = new[codes.size()];
  foreach (codes[i]) row_codes[i] = 16'(codes[i]);
  msa_model_pkg::msa_model_ref_encode_row(row_codes, beats, length, raw_start);
  void'(msa_model_pkg::msa_model_ref_layout(row_codes, widths, ends));
  row_blocks = codes.size() / MSA_REF_BLOCK;
  held = 0;
  for (int unsigned k = 0; k < row_blocks; k++) begin
    int unsigned keep;
    block_m block;
    block.width = widths[k];
    block.coded = k < raw_start;
    // the row held H(k - 1) + 1 beats before block k, and H never falls
    keep = msa_model_pkg::msa_model_ref_hold(row_blocks, k, ends[k]);
    if (keep < held || keep > held + 1)
      fail($sformatf("model: hold %0d after %0d at block %0d", keep, held, k));
    block.give = held + 1 - keep;
    gives_expected += block.give;
    held = keep;
    widths_seen[widths[k]]++;
    block.last = k + 1 == row_blocks;
    block.row  = row;
    block_queue.push_back(block);
  end
  // B - L beats go back over the row
  for (int unsigned k = 0; k < row_blocks; k++)
  block_queue[block_queue.size()-1-k].row_gives = row_blocks - length;

  if (held != length) fail($sformatf("model: final hold %0d, length %0d", held, length));
  foreach (beats[n]) begin
    beat.data = beats[n];
    beat.row_end = n + 1 == length;
    beat.row = row;
    beat_queue.push_back(beat);
    beats_expected++;
  end
  summary.raw_start = raw_start;
  summary.beats = length;
  summary.blocks = row_blocks;
  summary.row = row;
  row_queue.push_back(summary);
  if (raw_start == 0) rows_raw++;
  else if (raw_start == row_blocks) rows_coded++;
  else rows_partly_raw++;
  if (raw_start + 1 == row_blocks) rows_last_raw++;
endfunction

// row patterns
typedef enum int unsigned {
  ROW_FLAT,
  ROW_RAMP,
  ROW_RANDOM,
  ROW_NOISY,
  ROW_MIXED,
  ROW_LAST_RAW,
  ROW_KINDS
} row_kind_e;

function automatic int unsigned noise(int unsigned bits);
  int unsigned span;
  if (bits == 0) return 0;
  span = 1 << (bits - 1);
  return $urandom_range(2 * span - 1) - span;
endfunction

// one residual of exactly the given bit length, as a code difference
function automatic int unsigned step_of_length(int unsigned bits);
  int unsigned value;
  if (bits == 0) return 0;
  value = (1 << (bits - 1)) | ($urandom & ((1 << (bits - 1)) - 1));
  return msa_model_pkg::msa_model_ref_unfold(16'(value), 16'd0);
endfunction

function automatic void make_row(row_kind_e kind, int unsigned width, ref int unsigned codes[$]);
  int unsigned base;
  int unsigned slope;
  int unsigned bits;
  codes.delete();
  base = $urandom_range(65535);
  case (kind)
    ROW_FLAT:   for (int unsigned i = 0; i < width; i++) codes.push_back(base);
    ROW_RAMP: begin
      slope = $urandom_range(1) ? $urandom_range(40) : $urandom_range(65535);
      for (int unsigned i = 0; i < width; i++) codes.push_back((base + slope * (i / 2)) & 16'hFFFF);
    end
    ROW_RANDOM: for (int unsigned i = 0; i < width; i++) codes.push_back($urandom_range(65535));
    ROW_NOISY: begin
      bits = $urandom_range(16);
      for (int unsigned i = 0; i < width; i++) codes.push_back((base + noise(bits)) & 16'hFFFF);
    end
    ROW_MIXED: begin
      int unsigned i;
      i = 0;
      while (i < width) begin
        int unsigned run;
        int unsigned pick;
        run   = $urandom_range(1, 64);
        pick  = $urandom_range(3);
        bits  = $urandom_range(16);
        slope = $urandom_range(20);
        for (int unsigned j = 0; j < run && i < width; j++, i++) begin
          case (pick)
            0: codes.push_back(base);
            1: codes.push_back((base + slope * j) & 16'hFFFF);
            2: codes.push_back((base + noise(bits)) & 16'hFFFF);
            default: codes.push_back($urandom_range(65535));
          endcase
        end
      end
    end
    default: begin
      // Block 0 at width 15 takes 127 bits. Later blocks at width 16 take 133 bits and at 15
      // take 125, so choosing 16 only while the spare bits allow it keeps the spare between
      // 128 and 135, and the last block, always at 16, goes plain whenever the spare ends
      // below 133 (always for rows of two and three blocks).
      int unsigned blocks_in_row;
      int unsigned spare;
      int unsigned target;
      blocks_in_row = width / MSA_REF_BLOCK;
      spare = 2 * 128 - 127;
      codes.push_back(base);
      codes.push_back($urandom_range(65535));
      for (int unsigned i = 2; i < width; i++) begin
        int unsigned k;
        k = i / MSA_REF_BLOCK;
        if (i % MSA_REF_BLOCK == 0) begin
          target = (k + 1 == blocks_in_row || spare >= 133) ? 16 : 15;
          spare  = spare + 128 - (target == 16 ? 133 : 125);
        end else if (i == 2) target = 15;
        // one residual per block at the target length, the others no longer
        codes.push_back((codes[i-2] + ((i % MSA_REF_BLOCK == 3) ? step_of_length(target
                        ) : step_of_length($urandom_range(target)))) & 16'hFFFF);
      end
    end
  endcase
endfunction
