// Single-port RAM wrapper

module tbx_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic                 we,
    input  logic [ADDR_BITS-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_LIMIT_BITS;

  // Macro shapes of the PDK, picked by depth and width
  typedef enum int unsigned {
    MACRO_32X46,
    MACRO_64X256,
    MACRO_256X256,
    MACRO_256X128,
    MACRO_2048X39
  } macro_e;

  function automatic macro_e pick_macro();
    if (DEPTH <= 32) return MACRO_32X46;
    if (DEPTH <= 64) return MACRO_64X256;
    if (DEPTH <= 256 && WIDTH >= 256) return MACRO_256X256;
    if (WIDTH > 40) return MACRO_256X128;
    return MACRO_2048X39;
  endfunction

  function automatic int unsigned macro_depth(macro_e shape);
    case (shape)
      MACRO_32X46: return 32;
      MACRO_64X256: return 64;
      MACRO_256X256: return 256;
      MACRO_256X128: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned macro_width(macro_e shape);
    case (shape)
      MACRO_32X46: return 46;
      MACRO_64X256: return 256;
      MACRO_256X256: return 256;
      MACRO_256X128: return 128;
      default: return 39;
    endcase
  endfunction

  localparam macro_e SHAPE = pick_macro();
  localparam int unsigned TILE_DEPTH = macro_depth(SHAPE);
  localparam int unsigned TILE_WIDTH = macro_width(SHAPE);
  localparam int unsigned TILE_ADDR_BITS = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_WIDTH = COLUMNS * TILE_WIDTH;

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    // Write one word
    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    // Read one word, never past the array
    if (DEPTH == (1 << ADDR_BITS)) begin : g_full_read
      always_ff @(posedge clk) begin
        if (en && !we) begin
          rdata <= mem[addr];
        end
      end
    end else begin : g_guarded_read
      always_ff @(posedge clk) begin
        if (en && !we) begin
          rdata <= (addr < ADDR_BITS'(DEPTH)) ? mem[addr] : '0;
        end
      end
    end

  end else begin : g_macros

    logic [ROW_BITS-1:0] row;
    logic [TILE_ADDR_BITS-1:0] tile_addr;
    logic [PADDED_WIDTH-1:0] padded_wdata;
    logic [PADDED_WIDTH-1:0] row_rdata[1<<ROW_BITS];

    // Split the address into row and tile address
    if (ROWS > 1) begin : g_rows
      assign row = addr[ADDR_BITS-1:TILE_ADDR_BITS];
      assign tile_addr = addr[TILE_ADDR_BITS-1:0];
    end else begin : g_one_row
      assign row = '0;
      assign tile_addr = TILE_ADDR_BITS'(addr);
    end

    assign padded_wdata = PADDED_WIDTH'(wdata);

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      logic row_enable;
      assign row_enable = en && (row == ROW_BITS'(row_index));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = padded_wdata[column*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[row_index][column*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        if (SHAPE == MACRO_32X46) begin : g_32x46
          fakeram_32x46 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (SHAPE == MACRO_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (SHAPE == MACRO_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (SHAPE == MACRO_256X128) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
      end
    end

    if (ROWS > 1) begin : g_row_select
      logic [ROW_BITS-1:0] read_row;

      // Remember which row was read
      always_ff @(posedge clk) begin
        if (en && !we) begin
          read_row <= row;
        end
      end

      for (genvar spare = ROWS; spare < (1 << ROW_BITS); spare++) begin : g_spare
        assign row_rdata[spare] = '0;
      end

      assign rdata = row_rdata[read_row][WIDTH-1:0];
    end else begin : g_single_row
      assign rdata = row_rdata[0][WIDTH-1:0];
    end

  end

`ifndef SYNTHESIS
  // Keep accesses inside the array
  if (DEPTH < (1 << ADDR_BITS)) begin : g_range_check
    a_addr_in_range :
    assert property (@(posedge clk) (en === 1'b1) |-> (addr < ADDR_BITS'(DEPTH)))
    else $error("tbx_ram_sp: address %0d beyond depth %0d", addr, DEPTH);
  end
`endif

endmodule
