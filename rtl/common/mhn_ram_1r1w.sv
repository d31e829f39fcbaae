module mhn_ram_1r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
    parameter  bit          MACROS = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // macro table
  localparam int unsigned MACRO_FLOPS = 0;
  localparam int unsigned MACRO_64X64 = 1;
  localparam int unsigned MACRO_128X64 = 2;
  localparam int unsigned MACRO_32X46 = 3;

  function automatic int unsigned macro_width(input int unsigned kind);
    case (kind)
      MACRO_64X64:  return 64;
      MACRO_128X64: return 64;
      MACRO_32X46:  return 46;
      default:      return WIDTH;
    endcase
  endfunction

  function automatic int unsigned macro_depth(input int unsigned kind);
    case (kind)
      MACRO_64X64:  return 64;
      MACRO_128X64: return 128;
      MACRO_32X46:  return 32;
      default:      return DEPTH;
    endcase
  endfunction

  function automatic int unsigned tile_count(input int unsigned kind);
    return ((WIDTH + macro_width(kind) - 1) / macro_width(kind)) *
        ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind));
  endfunction

  // macro areas in thousandths of a square micron, width by height from the
  // SIZE line of each LEF
  function automatic longint unsigned macro_area(input int unsigned kind);
    case (kind)
      MACRO_64X64: return 234_080;  // fakeregfile_64x64, 8.360 by 28.000
      MACRO_128X64: return 280_896;  // fakeregfile_128x64, 8.360 by 33.600
      MACRO_32X46: return 102_144;  // fakeregfile_32x46, 6.080 by 16.800
      default: return 0;
    endcase
  endfunction

  function automatic longint unsigned tiles_area(input int unsigned kind);
    return longint'(tile_count(kind)) * macro_area(kind);
  endfunction

  // arrays below FLOP_LIMIT_BITS stay in flops unless MACROS is set. larger
  // ones are tiled onto the macro type of least area, and fewer instances
  // break a tie.
  function automatic int unsigned pick_macro();
    int unsigned best;
    logic smaller;
    logic fewer;
    if (!MACROS && (WIDTH * DEPTH < FLOP_LIMIT_BITS)) begin
      return MACRO_FLOPS;
    end
    best = MACRO_64X64;
    for (int unsigned kind = MACRO_64X64 + 1; kind <= MACRO_32X46; kind++) begin
      smaller = tiles_area(kind) < tiles_area(best);
      fewer   = tiles_area(kind) == tiles_area(best) && tile_count(kind) < tile_count(best);
      if (smaller || fewer) begin
        best = kind;
      end
    end
    return best;
  endfunction

  localparam int unsigned MACRO = pick_macro();
  localparam int unsigned TILE_W = macro_width(MACRO);
  localparam int unsigned TILE_D = macro_depth(MACRO);
  localparam int unsigned COLUMNS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam int unsigned TILE_ADDR_W = (TILE_D > 1) ? $clog2(TILE_D) : 1;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // a read of the address written in the same cycle returns the old word, in
  // the macros and in the flop array alike
  if (MACRO == MACRO_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        mem[write_addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= mem[read_addr];
      end
    end

  end else begin : g_macros

    logic [COLUMNS*TILE_W-1:0] write_data_padded;
    logic [ROWS-1:0][COLUMNS*TILE_W-1:0] read_data_tiles;
    logic [TILE_ADDR_W-1:0] read_tile_addr;
    logic [TILE_ADDR_W-1:0] write_tile_addr;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row_q;

    assign write_data_padded = (COLUMNS * TILE_W)'(write_data);
    assign read_tile_addr = TILE_ADDR_W'(read_addr);
    assign write_tile_addr = TILE_ADDR_W'(write_addr);

    if (ROWS > 1) begin : g_row_select
      assign read_row  = ROW_W'(read_addr >> TILE_ADDR_W);
      assign write_row = ROW_W'(write_addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    // read row for the output mux, data path only
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_row_q <= read_row;
      end
    end

    assign read_data = WIDTH'(read_data_tiles[read_row_q]);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_read;
      logic tile_write;

      assign tile_read  = read_enable && (read_row == ROW_W'(row));
      assign tile_write = write_enable && (write_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO == MACRO_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (tile_read),
              .raddr_in (read_tile_addr),
              .rdata_out(read_data_tiles[row][column*TILE_W+:TILE_W]),
              .wclk     (clk),
              .wen_in   (tile_write),
              .waddr_in (write_tile_addr),
              .wdata_in (write_data_padded[column*TILE_W+:TILE_W]),
              .wmask_in ('1)
          );
        end else if (MACRO == MACRO_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (tile_read),
              .raddr_in (read_tile_addr),
              .rdata_out(read_data_tiles[row][column*TILE_W+:TILE_W]),
              .wclk     (clk),
              .wen_in   (tile_write),
              .waddr_in (write_tile_addr),
              .wdata_in (write_data_padded[column*TILE_W+:TILE_W]),
              .wmask_in ('1)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (tile_read),
              .raddr_in (read_tile_addr),
              .rdata_out(read_data_tiles[row][column*TILE_W+:TILE_W]),
              .wclk     (clk),
              .wen_in   (tile_write),
              .waddr_in (write_tile_addr),
              .wdata_in (write_data_padded[column*TILE_W+:TILE_W]),
              .wmask_in ('1)
          );
        end
      end
    end

  end

endmodule
