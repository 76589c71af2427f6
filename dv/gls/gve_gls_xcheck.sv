// Reset from unknown state

`timescale 1ns / 1ps

module gve_gls_xcheck;

  // Reset and check lengths
  // The control outputs are checked from the second rising edge in reset on,
  // so one edge must load every reset value that reaches them.
  localparam integer RESET_CYCLES = 16;
  localparam integer KNOWN_AFTER = 1;
  localparam integer IDLE_CYCLES = 64;

  // Register reads after reset, the first with its setup phase in the first
  // cycle after reset, each taking three cycles
  localparam integer FIRST_READ = RESET_CYCLES + 1;
  localparam integer READS = 2;
  localparam integer READ_CYCLES = 3;

  reg clk;
  reg rst_n;
  reg apb_psel;
  reg apb_penable;
  reg apb_pwrite;
  reg [11:0] apb_paddr;
  reg [31:0] apb_pwdata;
  reg [3:0] apb_pstrb;
  reg [2:0] apb_pprot;
  reg axi_awready;
  reg axi_wready;
  reg [1:0] axi_bid;
  reg [1:0] axi_bresp;
  reg axi_bvalid;
  reg axi_arready;
  reg [1:0] axi_rid;
  reg [63:0] axi_rdata;
  reg [1:0] axi_rresp;
  reg axi_rlast;
  reg axi_rvalid;
  reg cand_tvalid;
  reg [63:0] cand_tdata;
  reg cand_tuser;
  reg cand_tlast;

  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire [1:0] axi_awid;
  wire [31:0] axi_awaddr;
  wire [7:0] axi_awlen;
  wire [2:0] axi_awsize;
  wire [1:0] axi_awburst;
  wire [3:0] axi_awcache;
  wire [2:0] axi_awprot;
  wire axi_awvalid;
  wire [63:0] axi_wdata;
  wire [7:0] axi_wstrb;
  wire axi_wlast;
  wire axi_wvalid;
  wire axi_bready;
  wire [1:0] axi_arid;
  wire [31:0] axi_araddr;
  wire [7:0] axi_arlen;
  wire [2:0] axi_arsize;
  wire [1:0] axi_arburst;
  wire [3:0] axi_arcache;
  wire [2:0] axi_arprot;
  wire axi_arvalid;
  wire axi_rready;
  wire cand_tready;
  wire irq_done;
  wire irq_error;

  integer cycle;
  integer failures;
  integer valid_cycles;

  gve_top u_top (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_apb_psel(apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite(apb_pwrite),
      .i_apb_paddr(apb_paddr),
      .i_apb_pwdata(apb_pwdata),
      .i_apb_pstrb(apb_pstrb),
      .i_apb_pprot(apb_pprot),
      .o_apb_prdata(apb_prdata),
      .o_apb_pready(apb_pready),
      .o_apb_pslverr(apb_pslverr),
      .o_axi_awid(axi_awid),
      .o_axi_awaddr(axi_awaddr),
      .o_axi_awlen(axi_awlen),
      .o_axi_awsize(axi_awsize),
      .o_axi_awburst(axi_awburst),
      .o_axi_awcache(axi_awcache),
      .o_axi_awprot(axi_awprot),
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(axi_awready),
      .o_axi_wdata(axi_wdata),
      .o_axi_wstrb(axi_wstrb),
      .o_axi_wlast(axi_wlast),
      .o_axi_wvalid(axi_wvalid),
      .i_axi_wready(axi_wready),
      .i_axi_bid(axi_bid),
      .i_axi_bresp(axi_bresp),
      .i_axi_bvalid(axi_bvalid),
      .o_axi_bready(axi_bready),
      .o_axi_arid(axi_arid),
      .o_axi_araddr(axi_araddr),
      .o_axi_arlen(axi_arlen),
      .o_axi_arsize(axi_arsize),
      .o_axi_arburst(axi_arburst),
      .o_axi_arcache(axi_arcache),
      .o_axi_arprot(axi_arprot),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(axi_arready),
      .i_axi_rid(axi_rid),
      .i_axi_rdata(axi_rdata),
      .i_axi_rresp(axi_rresp),
      .i_axi_rlast(axi_rlast),
      .i_axi_rvalid(axi_rvalid),
      .o_axi_rready(axi_rready),
      .i_cand_tvalid(cand_tvalid),
      .o_cand_tready(cand_tready),
      .i_cand_tdata(cand_tdata),
      .i_cand_tuser(cand_tuser),
      .i_cand_tlast(cand_tlast),
      .o_irq_done(irq_done),
      .o_irq_error(irq_error)
  );

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Registers read after reset and their reset values
  function [11:0] read_address(input integer index);
    read_address = (index == 0) ? 12'h000 : 12'h00C;
  endfunction

  function [31:0] read_value(input integer index);
    read_value = (index == 0) ? 32'h4756_4543 : 32'h0000_0000;
  endfunction

  function [8*8-1:0] read_name(input integer index);
    read_name = (index == 0) ? "ID" : "STATUS";
  endfunction

  // Report every unknown control output of one cycle
  task check_known;
    begin
      report(apb_pready, "o_apb_pready");
      report(apb_pslverr, "o_apb_pslverr");
      report(axi_awvalid, "o_axi_awvalid");
      report(axi_wvalid, "o_axi_wvalid");
      report(axi_bready, "o_axi_bready");
      report(axi_arvalid, "o_axi_arvalid");
      report(axi_rready, "o_axi_rready");
      report(cand_tready, "o_cand_tready");
      report(irq_done, "o_irq_done");
      report(irq_error, "o_irq_error");
    end
  endtask

  task report(input value, input [8*16-1:0] name);
    begin
      if (value !== 1'b0 && value !== 1'b1) begin
        failures = failures + 1;
        if (failures <= 40)
          $display(
              "[%0d] ERROR %0s is %b, %0s", cycle, name, value, rst_n ? "after reset" : "in reset"
          );
      end
    end
  endtask

  // Report every handshake and interrupt output that is high in a reset cycle
  task check_low;
    begin
      report_high(axi_awvalid, "o_axi_awvalid");
      report_high(axi_wvalid, "o_axi_wvalid");
      report_high(axi_bready, "o_axi_bready");
      report_high(axi_arvalid, "o_axi_arvalid");
      report_high(axi_rready, "o_axi_rready");
      report_high(cand_tready, "o_cand_tready");
      report_high(irq_done, "o_irq_done");
      report_high(irq_error, "o_irq_error");
    end
  endtask

  task report_high(input value, input [8*16-1:0] name);
    begin
      if (value === 1'b1) begin
        failures = failures + 1;
        if (failures <= 40) $display("[%0d] ERROR %0s is high in a reset cycle", cycle, name);
      end
    end
  endtask

  // Report an unknown payload in a cycle in which its channel is valid
  task check_payload;
    begin
      if (axi_awvalid === 1'b1) begin
        valid_cycles = valid_cycles + 1;
        if (^{axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awcache, axi_awprot} === 1'bx)
          report_payload("AW");
      end
      if (axi_wvalid === 1'b1) begin
        valid_cycles = valid_cycles + 1;
        if (^{axi_wdata, axi_wstrb, axi_wlast} === 1'bx) report_payload("W");
      end
      if (axi_arvalid === 1'b1) begin
        valid_cycles = valid_cycles + 1;
        if (^{axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arcache, axi_arprot} === 1'bx)
          report_payload("AR");
      end
    end
  endtask

  task report_payload(input [8*2-1:0] channel);
    begin
      failures = failures + 1;
      if (failures <= 40) $display("[%0d] ERROR %0s payload unknown while valid", cycle, channel);
    end
  endtask

  // Drive the APB inputs of the cycle that has just begun
  task drive_apb;
    integer phase;
    begin
      phase = cycle - FIRST_READ;
      if (phase >= 0 && phase < READS * READ_CYCLES) begin
        apb_psel <= 1'b1;
        apb_penable <= (phase % READ_CYCLES) != 0;
        apb_pwrite <= 1'b0;
        apb_paddr <= read_address(phase / READ_CYCLES);
        apb_pstrb <= 4'h0;
      end else begin
        apb_psel <= 1'b0;
        apb_penable <= 1'b0;
        apb_pwrite <= 1'bx;
        apb_paddr <= 'x;
        apb_pstrb <= 'x;
      end
    end
  endtask

  // Check PREADY against the read schedule, and the data of each read
  // PREADY must be low in every cycle but the third of each read.
  task check_apb;
    integer phase;
    integer index;
    reg ready_expected;
    begin
      phase = cycle - FIRST_READ;
      index = phase / READ_CYCLES;
      ready_expected = phase >= 0 && phase < READS * READ_CYCLES &&
          phase % READ_CYCLES == READ_CYCLES - 1;
      if ((apb_pready === 1'b0 || apb_pready === 1'b1) && apb_pready !== ready_expected) begin
        failures = failures + 1;
        if (failures <= 40)
          $display(
              "[%0d] ERROR o_apb_pready is %b, expected %b", cycle, apb_pready, ready_expected
          );
      end
      if (ready_expected) begin
        if (apb_prdata !== read_value(index) || apb_pslverr !== 1'b0) begin
          failures = failures + 1;
          if (failures <= 40)
            $display(
                "[%0d] ERROR read of %0s returned 0x%h with PSLVERR %b, expected 0x%h and 0",
                cycle,
                read_name(
                    index
                ),
                apb_prdata,
                apb_pslverr,
                read_value(
                    index
                )
            );
        end else begin
          $display("[%0d] gls_xcheck: read of %0s returned 0x%h", cycle, read_name(index),
                   apb_prdata);
        end
      end
    end
  endtask

  initial begin
    failures = 0;
    valid_cycles = 0;
    cycle = 0;

    // Hold the handshake inputs idle and leave the payload unknown
    rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'bx;
    apb_paddr = 'x;
    apb_pwdata = 'x;
    apb_pstrb = 'x;
    apb_pprot = 'x;
    axi_awready = 1'b0;
    axi_wready = 1'b0;
    axi_bid = 'x;
    axi_bresp = 'x;
    axi_bvalid = 1'b0;
    axi_arready = 1'b0;
    axi_rid = 'x;
    axi_rdata = 'x;
    axi_rresp = 'x;
    axi_rlast = 1'bx;
    axi_rvalid = 1'b0;
    cand_tvalid = 1'b0;
    cand_tdata = 'x;
    cand_tuser = 1'bx;
    cand_tlast = 1'bx;
    $display(
        "gls_xcheck: reset for %0d cycles, outputs known from reset cycle %0d, %0d reads, then %0d idle cycles",
        RESET_CYCLES, KNOWN_AFTER + 1, READS, IDLE_CYCLES);

    // Check just before each rising edge
    repeat (RESET_CYCLES + READS * READ_CYCLES + IDLE_CYCLES) begin
      @(negedge clk);
      if (cycle >= KNOWN_AFTER) begin
        check_known;
        check_apb;
        check_payload;
      end
      if (cycle >= KNOWN_AFTER && cycle <= RESET_CYCLES) check_low;
      if (cycle == RESET_CYCLES) $display("[%0d] gls_xcheck: reset released", cycle);
      @(posedge clk);
      cycle = cycle + 1;
      if (cycle == RESET_CYCLES) rst_n <= 1'b1;
      drive_apb;
    end

    $display("gls_xcheck: an AXI request channel was valid in %0d cycles", valid_cycles);
    if (failures == 0) $display("PASS gls_xcheck");
    else $display("FAIL gls_xcheck: %0d unknown or wrong control outputs", failures);
    $finish;
  end

endmodule
