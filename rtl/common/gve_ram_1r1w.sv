// One-read one-write RAM wrapper

module gve_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter string MACRO = "",
    parameter bit FORCE_MACRO = 1'b0,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_rd_en,
    input  logic [ADDR_WIDTH-1:0] i_rd_addr,
    output logic [     WIDTH-1:0] o_rd_data,
    input  logic                  i_wr_en,
    input  logic [ADDR_WIDTH-1:0] i_wr_addr,
    input  logic [     WIDTH-1:0] i_wr_data
);

  // Arrays above this size must be macros for the synthesis flow
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACRO = FORCE_MACRO || (WIDTH * DEPTH > FLOP_LIMIT_BITS);

  // Macro shapes
  localparam int MACRO_WIDTH =
      (MACRO == "fakeregfile_128x64") ? 64 :
      (MACRO == "fakeregfile_32x46") ? 46 :
      (MACRO == "fakeregfile_64x64") ? 64 : 0;

  localparam int MACRO_DEPTH =
      (MACRO == "fakeregfile_128x64") ? 128 :
      (MACRO == "fakeregfile_32x46") ? 32 :
      (MACRO == "fakeregfile_64x64") ? 64 : 0;

  if (USE_MACRO) begin : g_macro
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int TILE_ADDR_WIDTH = ROW_WIDTH + MACRO_ADDR_WIDTH;
    localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    if (MACRO_WIDTH == 0) begin : g_macro_check
      $error("gve_ram_1r1w: MACRO names no known register-file macro");
    end

    logic [TILE_ADDR_WIDTH-1:0] read_tile_addr;
    logic [TILE_ADDR_WIDTH-1:0] write_tile_addr;
    logic [ROW_WIDTH-1:0] read_row;
    logic [ROW_WIDTH-1:0] write_row;
    logic [MACRO_ADDR_WIDTH-1:0] read_macro_addr;
    logic [MACRO_ADDR_WIDTH-1:0] write_macro_addr;
    logic [PADDED_WIDTH-1:0] padded_wdata;
    logic [PADDED_WIDTH-1:0] row_rdata[ROWS];
    logic [PADDED_WIDTH-1:0] padded_rdata;
    logic [ROWS-1:0] row_read_enable;
    logic [ROWS-1:0] row_write_enable;

    // Split the addresses into row and macro word
    if (TILE_ADDR_WIDTH > ADDR_WIDTH) begin : g_addr_pad
      assign read_tile_addr  = {{(TILE_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, i_rd_addr};
      assign write_tile_addr = {{(TILE_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, i_wr_addr};
    end else begin : g_addr_same
      assign read_tile_addr  = i_rd_addr;
      assign write_tile_addr = i_wr_addr;
    end
    assign read_row = read_tile_addr[TILE_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
    assign write_row = write_tile_addr[TILE_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
    assign read_macro_addr = read_tile_addr[MACRO_ADDR_WIDTH-1:0];
    assign write_macro_addr = write_tile_addr[MACRO_ADDR_WIDTH-1:0];
    if (PADDED_WIDTH > WIDTH) begin : g_pad
      assign padded_wdata = {{(PADDED_WIDTH - WIDTH) {1'b0}}, i_wr_data};
    end else begin : g_no_pad
      assign padded_wdata = i_wr_data;
    end

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      assign row_read_enable[row_index]  = i_rd_en && (read_row == ROW_WIDTH'(row_index));
      assign row_write_enable[row_index] = i_wr_en && (write_row == ROW_WIDTH'(row_index));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] wdata;
        logic [MACRO_WIDTH-1:0] rdata;

        assign wdata = padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH] = rdata;

        // Instantiate the named macro
        // The write mask is tied to all ones because the wrapper writes whole words.
        if (MACRO == "fakeregfile_128x64") begin : g_fakeregfile_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_read_enable[row_index]),
              .raddr_in (read_macro_addr),
              .rdata_out(rdata),
              .wclk     (i_clk),
              .wen_in   (row_write_enable[row_index]),
              .waddr_in (write_macro_addr),
              .wdata_in (wdata),
              .wmask_in ('1)
          );
        end else if (MACRO == "fakeregfile_32x46") begin : g_fakeregfile_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_read_enable[row_index]),
              .raddr_in (read_macro_addr),
              .rdata_out(rdata),
              .wclk     (i_clk),
              .wen_in   (row_write_enable[row_index]),
              .waddr_in (write_macro_addr),
              .wdata_in (wdata),
              .wmask_in ('1)
          );
        end else if (MACRO == "fakeregfile_64x64") begin : g_fakeregfile_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_read_enable[row_index]),
              .raddr_in (read_macro_addr),
              .rdata_out(rdata),
              .wclk     (i_clk),
              .wen_in   (row_write_enable[row_index]),
              .waddr_in (write_macro_addr),
              .wdata_in (wdata),
              .wmask_in ('1)
          );
        end
      end
    end

    // Select the row that was read
    if (ROWS > 1) begin : g_rows
      logic [ROW_WIDTH-1:0] read_row_r;

      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          read_row_r <= read_row;
        end
      end

      assign padded_rdata = row_rdata[read_row_r];
    end else begin : g_single_row
      logic unused_row;

      assign unused_row   = ^{read_row, write_row};
      assign padded_rdata = row_rdata[0];
    end

    assign o_rd_data = padded_rdata[WIDTH-1:0];

    if (PADDED_WIDTH > WIDTH) begin : g_padding
      logic unused_padding;

      assign unused_padding = ^padded_rdata[PADDED_WIDTH-1:WIDTH];
    end
  end else begin : g_flops
    logic [WIDTH-1:0] storage [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        storage[i_wr_addr] <= i_wr_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rdata_r <= storage[i_rd_addr];
      end
    end

    assign o_rd_data = rdata_r;
  end

  // Assertions
`ifndef SYNTHESIS
  // The register-file macros leave a read of the word being written undefined
  assert property (@(posedge i_clk) i_rd_en && i_wr_en |-> i_rd_addr != i_wr_addr)
  else $error("gve_ram_1r1w: read of the address being written");

  if (DEPTH != 2 ** ADDR_WIDTH) begin : g_range_check
    assert property (@(posedge i_clk) i_rd_en |-> i_rd_addr < ADDR_WIDTH'(DEPTH))
    else $error("gve_ram_1r1w: read address beyond depth");

    assert property (@(posedge i_clk) i_wr_en |-> i_wr_addr < ADDR_WIDTH'(DEPTH))
    else $error("gve_ram_1r1w: write address beyond depth");
  end
`endif

endmodule
