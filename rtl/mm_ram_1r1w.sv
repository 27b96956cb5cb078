// One-read-one-write RAM with a one-cycle synchronous read and full-word writes.
module mm_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    parameter  bit          MACRO  = 1'b0,  // a macro even below the flop limit
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

`ifdef SYNTHESIS
  localparam int unsigned FLOP_BITS_MAX = 4096;

  // MACRO TABLE
  // The tiling with the lowest cost wins, counting unused bits plus a fixed charge per macro so that
  // a large array is not split into dozens of small macros. Ties keep the earlier entry.
  localparam longint unsigned TILE_COST_BITS = 4096;
  localparam int unsigned MACRO_KINDS = 3;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned macro_tiles(int unsigned kind);
    return ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind)) *
        ((WIDTH + macro_width(kind) - 1) / macro_width(kind));
  endfunction

  function automatic int unsigned best_macro();
    int unsigned best_kind = 0;
    longint unsigned best_cost = 64'hffff_ffff_ffff_ffff;
    for (int unsigned kind = 0; kind < MACRO_KINDS; kind++) begin
      longint unsigned tiles = longint'(macro_tiles(kind));
      longint unsigned capacity = tiles * macro_depth(kind) * macro_width(kind);
      longint unsigned unused = capacity - longint'(DEPTH) * WIDTH;
      longint unsigned cost = unused + tiles * TILE_COST_BITS;
      if (cost < best_cost) begin
        best_kind = kind;
        best_cost = cost;
      end
    end
    return best_kind;
  endfunction

  localparam bit USE_MACRO = MACRO || (DEPTH * WIDTH) > FLOP_BITS_MAX;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] memory_q  [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    // A read of the address being written returns the old word
    always_ff @(posedge clk) begin
      if (wr_en) begin
        memory_q[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data_q <= memory_q[rd_addr];
      end
    end

`ifdef SYNTHESIS
    assign rd_data = rd_data_q;
`else
    // Drive X unless the previous cycle was a read, so that a user relying on the macro holding its
    // output is caught in simulation.
    logic read_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_q <= 1'b0;
      end else begin
        read_q <= rd_en;
      end
    end

    assign rd_data = read_q ? rd_data_q : 'x;
`endif
  end

`ifdef SYNTHESIS
  if (USE_MACRO) begin : g_macro
    localparam int unsigned KIND = best_macro();
    localparam int unsigned TILE_DEPTH = macro_depth(KIND);
    localparam int unsigned TILE_WIDTH = macro_width(KIND);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLUMNS*TILE_WIDTH-1:0] wr_data_padded;
    logic [TILE_ADDR_W-1:0] tile_rd_addr;
    logic [TILE_ADDR_W-1:0] tile_wr_addr;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row_q;
    logic [COLUMNS*TILE_WIDTH-1:0] row_rd_data[ROWS];

    assign wr_data_padded = (COLUMNS * TILE_WIDTH)'(wr_data);
    assign tile_rd_addr   = TILE_ADDR_W'(rd_addr);
    assign tile_wr_addr   = TILE_ADDR_W'(wr_addr);

    if (ROWS > 1) begin : g_row
      assign rd_row = ROW_W'(rd_addr >> TILE_ADDR_W);
      assign wr_row = ROW_W'(wr_addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    // Register the row of a read to pick its tile one cycle later
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_row_q <= '0;
      end else if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    assign rd_data = WIDTH'(row_rd_data[rd_row_q]);

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_tile_row
      logic tile_rd_en;
      logic tile_wr_en;

      assign tile_rd_en = rd_en && (rd_row == ROW_W'(row_index));
      assign tile_wr_en = wr_en && (wr_row == ROW_W'(row_index));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_tile
        logic [TILE_WIDTH-1:0] tile_wr_data;
        logic [TILE_WIDTH-1:0] tile_rd_data;

        assign tile_wr_data = wr_data_padded[column*TILE_WIDTH+:TILE_WIDTH];
        assign row_rd_data[row_index][column*TILE_WIDTH+:TILE_WIDTH] = tile_rd_data;

        // Tie the bit mask high because the wrapper only writes whole words
        case (KIND)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rd_data),
                .wen_in   (tile_wr_en),
                .waddr_in (tile_wr_addr),
                .wdata_in (tile_wr_data),
                .wmask_in ('1)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rd_data),
                .wen_in   (tile_wr_en),
                .waddr_in (tile_wr_addr),
                .wdata_in (tile_wr_data),
                .wmask_in ('1)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rd_data),
                .wen_in   (tile_wr_en),
                .waddr_in (tile_wr_addr),
                .wdata_in (tile_wr_data),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end
  end
`endif

endmodule
