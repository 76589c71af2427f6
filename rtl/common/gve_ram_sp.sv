// One-port RAM wrapper

module gve_ram_sp #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter string MACRO = "",
    parameter bit FORCE_MACRO = 1'b0,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_en,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

  // Arrays above this size must be macros for the synthesis flow
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACRO = FORCE_MACRO || (WIDTH * DEPTH > FLOP_LIMIT_BITS);

  // Macro shapes
  localparam int MACRO_WIDTH =
      (MACRO == "fakeram7_64x21") ? 21 :
      (MACRO == "fakeram7_64x25") ? 25 :
      (MACRO == "fakeram7_64x28") ? 28 :
      (MACRO == "fakeram7_64x256") ? 256 :
      (MACRO == "fakeram7_128x64") ? 64 :
      (MACRO == "fakeram7_256x32") ? 32 :
      (MACRO == "fakeram7_256x34") ? 34 :
      (MACRO == "fakeram7_256x256") ? 256 :
      (MACRO == "fakeram7_2048x39") ? 39 :
      (MACRO == "fakeram_256x64") ? 64 :
      (MACRO == "fakeram_256x128") ? 128 :
      (MACRO == "fakeram_32x46") ? 46 :
      (MACRO == "fakeram_512x8") ? 8 :
      (MACRO == "fakeram_64x20") ? 20 :
      (MACRO == "fakeram_64x22") ? 22 : 0;

  localparam int MACRO_DEPTH =
      (MACRO == "fakeram7_64x21") ? 64 :
      (MACRO == "fakeram7_64x25") ? 64 :
      (MACRO == "fakeram7_64x28") ? 64 :
      (MACRO == "fakeram7_64x256") ? 64 :
      (MACRO == "fakeram7_128x64") ? 128 :
      (MACRO == "fakeram7_256x32") ? 256 :
      (MACRO == "fakeram7_256x34") ? 256 :
      (MACRO == "fakeram7_256x256") ? 256 :
      (MACRO == "fakeram7_2048x39") ? 2048 :
      (MACRO == "fakeram_256x64") ? 256 :
      (MACRO == "fakeram_256x128") ? 256 :
      (MACRO == "fakeram_32x46") ? 32 :
      (MACRO == "fakeram_512x8") ? 512 :
      (MACRO == "fakeram_64x20") ? 64 :
      (MACRO == "fakeram_64x22") ? 64 : 0;

  if (USE_MACRO) begin : g_macro
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int TILE_ADDR_WIDTH = ROW_WIDTH + MACRO_ADDR_WIDTH;
    localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    if (MACRO_WIDTH == 0) begin : g_macro_check
      $error("gve_ram_sp: MACRO names no known one-port macro");
    end

    logic [TILE_ADDR_WIDTH-1:0] tile_addr;
    logic [ROW_WIDTH-1:0] row;
    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [PADDED_WIDTH-1:0] padded_wdata;
    logic [PADDED_WIDTH-1:0] row_rdata[ROWS];
    logic [PADDED_WIDTH-1:0] padded_rdata;
    logic [ROWS-1:0] row_enable;

    // Split the address into row and macro word
    if (TILE_ADDR_WIDTH > ADDR_WIDTH) begin : g_addr_pad
      assign tile_addr = {{(TILE_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, i_addr};
    end else begin : g_addr_same
      assign tile_addr = i_addr;
    end
    assign row = tile_addr[TILE_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
    assign macro_addr = tile_addr[MACRO_ADDR_WIDTH-1:0];
    if (PADDED_WIDTH > WIDTH) begin : g_pad
      assign padded_wdata = {{(PADDED_WIDTH - WIDTH) {1'b0}}, i_wdata};
    end else begin : g_no_pad
      assign padded_wdata = i_wdata;
    end

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      assign row_enable[row_index] = i_en && (row == ROW_WIDTH'(row_index));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] wdata;
        logic [MACRO_WIDTH-1:0] rdata;

        assign wdata = padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH] = rdata;

        // Instantiate the named macro
        if (MACRO == "fakeram7_64x21") begin : g_fakeram7_64x21
          fakeram7_64x21 u_macro (
              .clk    (i_clk),
              .ce_in  (row_enable[row_index]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else if (MACRO == "fakeram7_64x25") begin : g_fakeram7_64x25
          fakeram7_64x25 u_macro (
              .clk    (i_clk),
              .ce_in  (row_enable[row_index]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else if (MACRO == "fakeram7_64x28") begin : g_fakeram7_64x28
          fakeram7_64x28 u_macro (
              .clk    (i_clk),
              .ce_in  (row_enable[row_index]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else if (MACRO == "fakeram7_64x256") begin : g_fakeram7_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_enable[row_index]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else if (MACRO == "fakeram7_128x64") begin : g_fakeram7_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (row_enable[row_index]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else if (MACRO == "fakeram7_256x32") begin : g_fakeram7_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (row_enable[row_index]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else if (MACRO == "fakeram7_256x34") begin : g_fakeram7_256x34
          fakeram7_256x34 u_macro (
              .clk    (i_clk),
              .ce_in  (row_enable[row_index]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else if (MACRO == "fakeram7_256x256") begin : g_fakeram7_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_enable[row_index]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else if (MACRO == "fakeram7_2048x39") begin : g_fakeram7_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (row_enable[row_index]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else if (MACRO == "fakeram_256x64") begin : g_fakeram_256x64
          fakeram_256x64 u_macro (
              .clk    (i_clk),
              .ce_in  (row_enable[row_index]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else if (MACRO == "fakeram_256x128") begin : g_fakeram_256x128
          fakeram_256x128 u_macro (
              .clk    (i_clk),
              .ce_in  (row_enable[row_index]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else if (MACRO == "fakeram_32x46") begin : g_fakeram_32x46
          fakeram_32x46 u_macro (
              .clk    (i_clk),
              .ce_in  (row_enable[row_index]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else if (MACRO == "fakeram_512x8") begin : g_fakeram_512x8
          fakeram_512x8 u_macro (
              .clk    (i_clk),
              .ce_in  (row_enable[row_index]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else if (MACRO == "fakeram_64x20") begin : g_fakeram_64x20
          fakeram_64x20 u_macro (
              .clk    (i_clk),
              .ce_in  (row_enable[row_index]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else if (MACRO == "fakeram_64x22") begin : g_fakeram_64x22
          fakeram_64x22 u_macro (
              .clk    (i_clk),
              .ce_in  (row_enable[row_index]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end
      end
    end

    // Select the row that was read
    if (ROWS > 1) begin : g_rows
      logic [ROW_WIDTH-1:0] read_row_r;

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          read_row_r <= row;
        end
      end

      assign padded_rdata = row_rdata[read_row_r];
    end else begin : g_single_row
      logic unused_row;

      assign unused_row   = ^row;
      assign padded_rdata = row_rdata[0];
    end

    assign o_rdata = padded_rdata[WIDTH-1:0];

    if (PADDED_WIDTH > WIDTH) begin : g_padding
      logic unused_padding;

      assign unused_padding = ^padded_rdata[PADDED_WIDTH-1:WIDTH];
    end
  end else begin : g_flops
    logic [WIDTH-1:0] storage [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        storage[i_addr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rdata_r <= storage[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end

  // Assertions
`ifndef SYNTHESIS
  if (DEPTH != 2 ** ADDR_WIDTH) begin : g_range_check
    assert property (@(posedge i_clk) i_en |-> i_addr < ADDR_WIDTH'(DEPTH))
    else $error("gve_ram_sp: address beyond depth");
  end
`endif

endmodule
