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

// row format, written from the specification
function automatic int bitlen(input logic [15:0] value);
  for (int bit_index = 15; bit_index >= 0; bit_index--) begin
    if (value[bit_index]) return bit_index + 1;
  end
  return 0;
endfunction

function automatic logic [15:0] map_residual(input logic [15:0] current,
                                             input logic [15:0] left2);
  logic signed [15:0] difference;
  difference = current - left2;
  if (difference >= 0) return 16'(2 * int'(difference));
  return 16'(-2 * int'(difference) - 1);
endfunction

function automatic logic [15:0] unmap_residual(input logic [15:0] mapped);
  int difference;
  difference = mapped[0] ? -((int'(mapped) + 1) / 2) : int'(mapped) / 2;
  return 16'(difference);
endfunction

// one row: its codes, its stored bits and the place of each block
logic [15:0] row_codes     [];
bit          row_stream    [$ ];
int          block_begin   [];
int          block_finish  [];
bit          block_coded   [];
int          block_width   [];
int          row_raw_start;
int          row_bits;
int          row_beats;

task automatic put_field(input logic [15:0] value, input int size);
  for (int bit_index = 0; bit_index < size; bit_index++) row_stream.push_back(value[bit_index]);
endtask

task automatic encode_row(input int width);
  int count;
  int used;
  count = width / 8;
  row_stream.delete();
  block_begin   = new[count];
  block_finish  = new[count];
  block_coded   = new[count];
  block_width   = new[count];
  row_raw_start = count;
  used          = 0;
  for (int block = 0; block < count; block++) begin
    int first;
    int widest;
    int size;
    first  = (block == 0) ? 2 : 8 * block;
    widest = 0;
    for (int column = first; column < 8 * block + 8; column++) begin
      int length;
      length = bitlen(map_residual(row_codes[column], row_codes[column-2]));
      if (length > widest) widest = length;
    end
    size = (block == 0) ? 5 + 32 + 6 * widest : 5 + 8 * widest;
    if (row_raw_start == count && used + size > 128 * (block + 1)) row_raw_start = block;
    block_begin[block] = used;
    block_coded[block] = row_raw_start == count;
    block_width[block] = widest;
    if (block_coded[block]) begin
      put_field(16'(widest), 5);
      if (block == 0) begin
        put_field(row_codes[0], 16);
        put_field(row_codes[1], 16);
      end
      for (int column = first; column < 8 * block + 8; column++) begin
        put_field(map_residual(row_codes[column], row_codes[column-2]), widest);
      end
    end else begin
      for (int column = 8 * block; column < 8 * block + 8; column++) begin
        put_field(row_codes[column], 16);
      end
    end
    used = row_stream.size();
    block_finish[block] = used;
  end
  row_bits  = used;
  row_beats = (used + 127) / 128;
  while (row_stream.size() < 128 * row_beats) row_stream.push_back(1'b0);
endtask

function automatic logic [BEAT_BITS-1:0] stream_beat(input int index);
  logic [BEAT_BITS-1:0] data;
  for (int bit_index = 0; bit_index < BEAT_BITS; bit_index++) begin
    data[bit_index] = row_stream[BEAT_BITS*index+bit_index];
  end
  return data;
endfunction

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
        row_codes[column] = row_codes[column-2] + unmap_residual(mapped);
      end
    end
  end
endtask
