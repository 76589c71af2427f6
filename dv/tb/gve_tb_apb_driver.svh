// APB4 manager

class gve_tb_apb_driver;
  string name;
  virtual gve_tb_apb_if vif;
  semaphore lock;
  int unsigned accesses;
  int unsigned max_wait = 16;

  function new(string name, virtual gve_tb_apb_if vif);
    this.name = name;
    this.vif = vif;
    lock = new(1);
  endfunction

  function void idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endfunction

  // Run one access whose setup phase is the current cycle. The caller must be
  // at a clock edge, and the access ends at the edge that samples PREADY high.
  task access (input bit write, input logic [11:0] addr, input logic [31:0] wdata,
               input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    int unsigned wait_cycles;
    lock.get();

    // Setup phase
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= write ? wdata : $urandom();
    vif.pstrb <= write ? strb : 4'h0;
    vif.pprot <= 3'($urandom());
    @(posedge vif.clk);
    if (vif.pready === 1'b1)
      gve_tb_log::error($sformatf("%s: PREADY high in the setup phase", name));

    // Access phase
    vif.penable <= 1'b1;
    wait_cycles = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.pready === 1'b1) break;
      wait_cycles++;
      if (wait_cycles > max_wait) begin
        gve_tb_log::error($sformatf(
                          "%s: no PREADY within %0d cycles at 0x%03h", name, max_wait, addr));
        break;
      end
    end
    rdata  = vif.prdata;
    slverr = (vif.pslverr === 1'b1);
    if (wait_cycles != 1 && wait_cycles <= max_wait)
      gve_tb_log::error($sformatf("%s: 0x%03h took %0d wait states", name, addr, wait_cycles));
    idle();
    accesses++;
    lock.put();
  endtask

  task write(input logic [11:0] addr, input logic [31:0] data, input bit expect_error = 1'b0);
    logic [31:0] rdata;
    bit slverr;
    access (1'b1, addr, data, 4'hF, rdata, slverr);
    if (slverr != expect_error)
      gve_tb_log::error($sformatf(
                        "%s: write 0x%08h to 0x%03h gave PSLVERR %0d, expected %0d",
                        name,
                        data,
                        addr,
                        slverr,
                        expect_error
                        ));
  endtask

  // Write without checking PSLVERR, returning it
  task write_status(input logic [11:0] addr, input logic [31:0] data, output bit slverr);
    logic [31:0] rdata;
    access (1'b1, addr, data, 4'hF, rdata, slverr);
  endtask

  task read(input logic [11:0] addr, output logic [31:0] data, input bit expect_error = 1'b0);
    bit slverr;
    access (1'b0, addr, '0, 4'h0, data, slverr);
    if (slverr != expect_error)
      gve_tb_log::error(
          $sformatf(
          "%s: read of 0x%03h gave PSLVERR %0d, expected %0d", name, addr, slverr, expect_error));
  endtask

  // Read and compare with an expected value under a mask
  task read_check(input logic [11:0] addr, input logic [31:0] expected,
                  input logic [31:0] mask = '1, input string what = "");
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      gve_tb_log::error($sformatf(
                        "%s: %s read 0x%08h at 0x%03h, expected 0x%08h (mask 0x%08h)",
                        name,
                        what,
                        data,
                        addr,
                        expected,
                        mask
                        ));
  endtask
endclass
