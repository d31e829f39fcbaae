module mhn_ram_sp #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // macro table
  localparam int unsigned MACRO_FLOPS = 0;
  localparam int unsigned MACRO_256X256 = 1;
  localparam int unsigned MACRO_64X256 = 2;
  localparam int unsigned MACRO_2048X39 = 3;

  function automatic int unsigned macro_width(input int unsigned kind);
    case (kind)
      MACRO_256X256: return 256;
      MACRO_64X256:  return 256;
      MACRO_2048X39: return 39;
      default:       return WIDTH;
    endcase
  endfunction

  function automatic int unsigned macro_depth(input int unsigned kind);
    case (kind)
      MACRO_256X256: return 256;
      MACRO_64X256:  return 64;
      MACRO_2048X39: return 2048;
      default:       return DEPTH;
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
      MACRO_256X256: return 2_793_000;  // fakeram7_256x256, 33.250 by 84.000
      MACRO_64X256: return 1_556_100;  // fakeram7_64x256, 33.250 by 46.800
      MACRO_2048X39: return 3_386_978;  // fakeram7_2048x39, 20.330 by 166.600
      default: return 0;
    endcase
  endfunction

  function automatic longint unsigned tiles_area(input int unsigned kind);
    return longint'(tile_count(kind)) * macro_area(kind);
  endfunction

  // arrays below FLOP_LIMIT_BITS stay in flops. larger ones are tiled onto the
  // macro type of least area, and fewer instances break a tie. the macros
  // have no write mask, so a write always replaces the whole word.
  function automatic int unsigned pick_macro();
    int unsigned best;
    logic smaller;
    logic fewer;
    if (WIDTH * DEPTH < FLOP_LIMIT_BITS) begin
      return MACRO_FLOPS;
    end
    best = MACRO_256X256;
    for (int unsigned kind = MACRO_256X256 + 1; kind <= MACRO_2048X39; kind++) begin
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

  if (MACRO == MACRO_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (enable && write) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (enable && !write) begin
        rdata <= mem[addr];
      end
    end

  end else begin : g_macros

    logic [COLUMNS*TILE_W-1:0] wdata_padded;
    logic [ROWS-1:0][COLUMNS*TILE_W-1:0] rdata_tiles;
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row_select;
    logic [ROW_W-1:0] row_select_q;

    assign wdata_padded = (COLUMNS * TILE_W)'(wdata);
    assign tile_addr = TILE_ADDR_W'(addr);

    if (ROWS > 1) begin : g_row_select
      assign row_select = ROW_W'(addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign row_select = '0;
    end

    // read row for the output mux, data path only
    always_ff @(posedge clk) begin
      if (enable && !write) begin
        row_select_q <= row_select;
      end
    end

    assign rdata = WIDTH'(rdata_tiles[row_select_q]);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_enable;

      assign tile_enable = enable && (row_select == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO == MACRO_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[column*TILE_W+:TILE_W]),
              .rd_out (rdata_tiles[row][column*TILE_W+:TILE_W])
          );
        end else if (MACRO == MACRO_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[column*TILE_W+:TILE_W]),
              .rd_out (rdata_tiles[row][column*TILE_W+:TILE_W])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[column*TILE_W+:TILE_W]),
              .rd_out (rdata_tiles[row][column*TILE_W+:TILE_W])
          );
        end
      end
    end

  end

endmodule
