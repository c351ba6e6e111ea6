typedef enum int {
  ROW_FLAT,
  ROW_RANDOM,
  ROW_LOW,
  ROW_HIGH,
  ROW_RAW0,
  ROW_SWEEP,
  ROW_NOISE,
  ROW_EXACT,
  ROW_AIM,
  ROW_KINDS
} row_kind_e;

// one row: its codes, its stored beats and the place of each block
logic [15:0] row_codes[];
logic [BEAT_BITS-1:0] row_data[];
int block_begin[];
int block_finish[];
bit block_coded[];
int block_width[];
int row_raw_start;
int row_bits;
int row_beats;

// the row as the bit-exact model's encoder stores it
task automatic encode_row();
  msa_model_pkg::msa_model_ref_encode_row(row_codes, row_data, row_beats, row_raw_start);
  void'(msa_model_pkg::msa_model_ref_layout(row_codes, block_width, block_finish));
  block_begin = new[block_finish.size()];
  block_coded = new[block_finish.size()];
  foreach (block_finish[block]) begin
    block_begin[block] = (block == 0) ? 0 : block_finish[block-1];
    block_coded[block] = block < row_raw_start;
  end
  row_bits = block_finish[block_finish.size()-1];
endtask

// faults of a stored row: a field overwritten, and a beat of random bits after the row
task automatic overwrite_field(input int position, input int size, input logic [15:0] value);
  for (int bit_index = 0; bit_index < size; bit_index++) begin
    row_data[(position+bit_index)/BEAT_BITS][(position+bit_index)%BEAT_BITS] = value[bit_index];
  end
endtask

task automatic add_random_beat();
  row_data = new[row_data.size() + 1] (row_data);
  for (int bit_index = 0; bit_index < BEAT_BITS; bit_index++) begin
    row_data[row_data.size()-1][bit_index] = 1'($urandom);
  end
endtask

// residual of a chosen bit length
function automatic logic [15:0] residual_of_length(input int length);
  logic [15:0] value;
  if (length == 0) return '0;
  value = 16'($urandom) & 16'((32'd1 << length) - 1);
  value[length-1] = 1'b1;
  return value;
endfunction

task automatic make_row(input int width, input int row_index, input row_kind_e kind);
  row_codes = new[width];
  row_codes[0] = 16'($urandom);
  row_codes[1] = 16'($urandom);
  for (int block = 0; block < width / 8; block++) begin
    int target;
    int first;
    int forced;
    case (kind)
      ROW_FLAT:  target = 0;
      ROW_LOW:   target = $urandom_range(0, 6);
      ROW_HIGH:  target = (block == 0) ? $urandom_range(0, 8) : $urandom_range(15, 16);
      ROW_RAW0:  target = (block == 0) ? 16 : $urandom_range(0, 16);
      ROW_SWEEP: target = (block + row_index) % 17;
      ROW_EXACT: target = (block == width / 8 - 1) ? 0 : $urandom_range(0, 6);
      ROW_AIM:   target = $urandom_range(0, 16);
      default:   target = $urandom_range(0, 16);
    endcase
    first  = (block == 0) ? 2 : 8 * block;
    forced = $urandom_range(first, 8 * block + 7);
    for (int column = first; column < 8 * block + 8; column++) begin
      logic [15:0] mapped;
      if (kind == ROW_NOISE) begin
        row_codes[column] = 16'($urandom);
      end else begin
        if (column == forced) mapped = residual_of_length(target);
        else mapped = residual_of_length($urandom_range(0, target));
        row_codes[column] = msa_model_pkg::msa_model_ref_unfold(mapped, row_codes[column-2]);
      end
    end
  end
endtask
