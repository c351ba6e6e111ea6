module msa_ram_sp
  import msa_ram_pkg::*;
#(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              sleep,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam bit USE_FLOPS = WIDTH * DEPTH <= MSA_RAM_FLOP_MAX_BITS;

  // platform single-port macros, all with liberty and lef views
  typedef enum int unsigned {
    RAM7_2048X39,
    RAM7_256X256,
    RAM7_64X256,
    RAM7_256X32,
    RAM7_256X34,
    RAM7_128X64,
    RAM_256X128,
    RAM_256X64,
    RAM7_64X21,
    RAM7_64X25,
    RAM7_64X28,
    RAM_32X46,
    RAM_512X8,
    RAM_64X20,
    RAM_64X22,
    NUM_MACROS
  } macro_e;

  localparam msa_ram_shape_t MACRO_SHAPE[NUM_MACROS] = '{
      '{depth: 2048, width: 39},
      '{depth: 256, width: 256},
      '{depth: 64, width: 256},
      '{depth: 256, width: 32},
      '{depth: 256, width: 34},
      '{depth: 128, width: 64},
      '{depth: 256, width: 128},
      '{depth: 256, width: 64},
      '{depth: 64, width: 21},
      '{depth: 64, width: 25},
      '{depth: 64, width: 28},
      '{depth: 32, width: 46},
      '{depth: 512, width: 8},
      '{depth: 64, width: 20},
      '{depth: 64, width: 22}
  };

  function automatic macro_e pick_macro();
    macro_e best;
    best = RAM7_2048X39;
    for (int unsigned kind = 1; kind < NUM_MACROS; kind++) begin
      if (msa_ram_better(MACRO_SHAPE[kind], MACRO_SHAPE[best], 64'(WIDTH), 64'(DEPTH)))
        best = macro_e'(kind);
    end
    return best;
  endfunction

  logic access;
  logic read;

  assign access = ce & ~sleep;
  assign read   = access & ~we;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (access && we) mem[addr] <= wdata;
    end

    always_ff @(posedge clk) begin
      if (read) rdata_q <= mem[addr];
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

    logic [TILE_ADDR_W-1:0]             tile_addr;
    logic [      ROW_W-1:0]             row;
    logic [       ROWS-1:0]             tile_ce;
    logic [     WIDE_W-1:0]             wdata_wide;
    logic [  ROW_SLOTS-1:0][WIDE_W-1:0] rdata_wide;

    // address split
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] row_q;

      assign tile_addr = addr[TILE_ADDR_W-1:0];
      assign row       = addr[ADDR_W-1:TILE_ADDR_W];

      always_ff @(posedge clk) begin
        if (read) row_q <= row;
      end

      // row_q moves only on a read, and the macros hold rd_out through writes and idle
      // clocks, so rdata holds until the next read
      assign rdata = rdata_wide[row_q][WIDTH-1:0];
    end else begin : g_one_row
      always_comb begin
        tile_addr = '0;
        tile_addr[ADDR_W-1:0] = addr;
      end
      assign row   = '0;
      assign rdata = rdata_wide[0][WIDTH-1:0];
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
      // the enable leaves the write enable out, so that its wide fan-out to the macros' we_in
      // pins stays off the enable path
      assign tile_ce[r] = access & (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (MACRO)
          RAM7_2048X39: begin : g_tile
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          RAM7_256X256: begin : g_tile
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          RAM7_64X256: begin : g_tile
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          RAM7_256X32: begin : g_tile
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          RAM7_256X34: begin : g_tile
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          RAM7_128X64: begin : g_tile
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          RAM_256X128: begin : g_tile
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          RAM_256X64: begin : g_tile
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          RAM7_64X21: begin : g_tile
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          RAM7_64X25: begin : g_tile
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          RAM7_64X28: begin : g_tile
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          RAM_32X46: begin : g_tile
            fakeram_32x46 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          RAM_512X8: begin : g_tile
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          RAM_64X20: begin : g_tile
            fakeram_64x20 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          default:
          begin : g_tile
            fakeram_64x22 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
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
  // access counters read by the testbench
  int access_count;
  int sleep_access_count;

  initial begin
    access_count = 0;
    sleep_access_count = 0;
    forever begin
      @(posedge clk);
      if (ce === 1'b1) access_count++;
      if (ce === 1'b1 && sleep === 1'b1) sleep_access_count++;
    end
  end
`endif

  // assertions
  a_no_access_asleep :
  assert property (@(posedge clk) !(ce === 1'b1 && sleep === 1'b1))
  else $error("%m: access while sleep is high");

  a_known_request :
  assert property (@(posedge clk) ce === 1'b1 |-> !$isunknown({we, addr}))
  else $error("%m: unknown write enable or address");

  a_address_in_range :
  assert property (@(posedge clk) ce === 1'b1 |-> 32'(addr) < DEPTH)
  else $error("%m: address %0d beyond depth %0d", addr, DEPTH);

`ifndef SYNTHESIS
  // The wrapper has no reset, so unknown controls are accepted until they are first driven,
  // which covers the clocks before the users leave reset.
  logic controls_known;

  initial begin
    controls_known = 1'b0;
    forever begin
      @(posedge clk);
      if (!$isunknown({ce, sleep})) controls_known = 1'b1;
    end
  end

  a_known_controls :
  assert property (@(posedge clk) controls_known |-> !$isunknown({ce, sleep}))
  else $error("%m: unknown ce or sleep");
`endif

endmodule
