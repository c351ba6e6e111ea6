module msa_ram_1r1w
  import msa_ram_pkg::*;
#(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              sleep,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  localparam bit USE_FLOPS = WIDTH * DEPTH <= MSA_RAM_FLOP_MAX_BITS;

  // platform register-file macros, all with liberty and lef views
  typedef enum int unsigned {
    REGFILE_128X64,
    REGFILE_64X64,
    REGFILE_32X46,
    NUM_MACROS
  } macro_e;

  localparam msa_ram_shape_t MACRO_SHAPE[NUM_MACROS] = '{
      '{depth: 128, width: 64},
      '{depth: 64, width: 64},
      '{depth: 32, width: 46}
  };

  function automatic macro_e pick_macro();
    macro_e best;
    best = REGFILE_128X64;
    for (int unsigned kind = 1; kind < NUM_MACROS; kind++) begin
      if (msa_ram_better(MACRO_SHAPE[kind], MACRO_SHAPE[best], 64'(WIDTH), 64'(DEPTH)))
        best = macro_e'(kind);
    end
    return best;
  endfunction

  logic read;
  logic write;

  assign read  = re & ~sleep;
  assign write = we & ~sleep;

  // A read and a write of one address in the same clock return the stored word, not the
  // new one. The macros are assumed to behave the same way with both clocks tied.
  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (write) mem[waddr] <= wdata;
    end

    always_ff @(posedge clk) begin
      if (read) rdata_q <= mem[raddr];
    end

    assign rdata = rdata_q;
  end else begin : g_macros
    localparam macro_e MACRO = pick_macro();
    localparam int unsigned TILE_DEPTH = int'(MACRO_SHAPE[MACRO].depth);
    localparam int unsigned TILE_WIDTH = int'(MACRO_SHAPE[MACRO].width);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned WIDE_W = COLS * TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned ROW_SLOTS = 2 ** ROW_W;

    logic [TILE_ADDR_W-1:0]             tile_raddr;
    logic [TILE_ADDR_W-1:0]             tile_waddr;
    logic [      ROW_W-1:0]             read_row;
    logic [      ROW_W-1:0]             write_row;
    logic [       ROWS-1:0]             tile_re;
    logic [       ROWS-1:0]             tile_we;
    logic [     WIDE_W-1:0]             wdata_wide;
    logic [  ROW_SLOTS-1:0][WIDE_W-1:0] rdata_wide;

    // address split
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row_q;

      assign tile_raddr = raddr[TILE_ADDR_W-1:0];
      assign tile_waddr = waddr[TILE_ADDR_W-1:0];
      assign read_row   = raddr[ADDR_W-1:TILE_ADDR_W];
      assign write_row  = waddr[ADDR_W-1:TILE_ADDR_W];

      always_ff @(posedge clk) begin
        if (read) read_row_q <= read_row;
      end

      assign rdata = rdata_wide[read_row_q][WIDTH-1:0];
    end else begin : g_one_row
      always_comb begin
        tile_raddr = '0;
        tile_waddr = '0;
        tile_raddr[ADDR_W-1:0] = raddr;
        tile_waddr[ADDR_W-1:0] = waddr;
      end
      assign read_row  = '0;
      assign write_row = '0;
      assign rdata     = rdata_wide[0][WIDTH-1:0];
    end

    always_comb begin
      wdata_wide = '0;
      wdata_wide[WIDTH-1:0] = wdata;
    end

    // row slots past the last macro row read as zero, so the row mux never indexes past its end
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_spare_row
      assign rdata_wide[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign tile_re[r] = read & (read_row == ROW_W'(r));
      assign tile_we[r] = write & (write_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (MACRO)
          REGFILE_128X64: begin : g_tile
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (tile_re[r]),
                .raddr_in (tile_raddr),
                .rdata_out(rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (tile_we[r]),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
          REGFILE_64X64: begin : g_tile
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (tile_re[r]),
                .raddr_in (tile_raddr),
                .rdata_out(rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (tile_we[r]),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
          default:
          begin : g_tile
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (tile_re[r]),
                .raddr_in (tile_raddr),
                .rdata_out(rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (tile_we[r]),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
        endcase
      end
    end

    // padding columns and the rows beyond DEPTH are never read
    logic unused_rdata_pad;
    assign unused_rdata_pad = ^rdata_wide;
  end

`ifndef SYNTHESIS
  // access counters read by the testbench, one count per port operation
  int access_count;
  int sleep_access_count;

  initial begin
    access_count = 0;
    sleep_access_count = 0;
    forever begin
      @(posedge clk);
      if (re === 1'b1) access_count++;
      if (we === 1'b1) access_count++;
      if (re === 1'b1 && sleep === 1'b1) sleep_access_count++;
      if (we === 1'b1 && sleep === 1'b1) sleep_access_count++;
    end
  end
`endif

  // assertions
  a_no_access_asleep :
  assert property (@(posedge clk) !((re === 1'b1 || we === 1'b1) && sleep === 1'b1))
  else $error("%m: access while sleep is high");

  a_known_read :
  assert property (@(posedge clk) re === 1'b1 |-> !$isunknown(raddr))
  else $error("%m: unknown read address");

  a_known_write :
  assert property (@(posedge clk) we === 1'b1 |-> !$isunknown(waddr))
  else $error("%m: unknown write address");

  a_read_in_range :
  assert property (@(posedge clk) re === 1'b1 |-> 32'(raddr) < DEPTH)
  else $error("%m: read address %0d beyond depth %0d", raddr, DEPTH);

  a_write_in_range :
  assert property (@(posedge clk) we === 1'b1 |-> 32'(waddr) < DEPTH)
  else $error("%m: write address %0d beyond depth %0d", waddr, DEPTH);

`ifndef SYNTHESIS
  // The wrapper has no reset, so unknown controls are accepted until they are first driven,
  // which covers the clocks before the users leave reset.
  logic controls_known;

  initial begin
    controls_known = 1'b0;
    forever begin
      @(posedge clk);
      if (!$isunknown({re, we, sleep})) controls_known = 1'b1;
    end
  end

  a_known_controls :
  assert property (@(posedge clk) controls_known |-> !$isunknown({re, we, sleep}))
  else $error("%m: unknown re, we or sleep");
`endif

endmodule
