// APB4 master for the testbench
module mbt_apb_master #(
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned DATA_W = 32
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    output logic                psel_o,
    output logic                penable_o,
    output logic                pwrite_o,
    output logic [  ADDR_W-1:0] paddr_o,
    output logic [  DATA_W-1:0] pwdata_o,
    output logic [DATA_W/8-1:0] pstrb_o,
    output logic [         2:0] pprot_o,
    input  logic                pready_i,
    input  logic [  DATA_W-1:0] prdata_i,
    input  logic                pslverr_i
);

  localparam int unsigned STRB_W = DATA_W / 8;
  localparam time DRIVE_DELAY = 100ps;

  // Settings
  int unsigned max_wait = 16;
  // Exact wait-state count that every transfer must show, or -1 for any
  int expected_waits = -1;
  int unsigned idle_max = 0;
  bit quiet = 1'b1;

  // Results
  int unsigned errors = 0;
  int unsigned transfers = 0;
  int unsigned waits_seen = 0;
  time end_time = '1;
  longint unsigned cycle = 0;

  initial begin
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    paddr_o   = '0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  function automatic void fail(input string text);
    errors++;
    $display("ERROR: apb: %s (cycle %0d, %0t)", text, cycle, $time);
  endfunction

  // One transfer. Outputs change a little after the clock edge, so the slave
  // samples them without a race. A call made right as the previous transfer
  // ends starts its setup phase at once, so transfers can run back to back.
  task automatic transfer(input bit write, input logic [ADDR_W-1:0] addr,
                          input logic [DATA_W-1:0] data, input logic [STRB_W-1:0] strb,
                          output logic [DATA_W-1:0] rdata, output logic slverr);
    int unsigned idle;
    int unsigned waits;

    idle = (idle_max == 0) ? 0 : $urandom_range(idle_max, 0);
    if ($time != end_time || idle != 0) begin
      repeat (idle + 1) @(posedge clk_i);
      #(DRIVE_DELAY);
    end

    // setup phase
    psel_o    = 1'b1;
    penable_o = 1'b0;
    pwrite_o  = write;
    paddr_o   = addr;
    pwdata_o  = write ? data : DATA_W'($urandom());
    pstrb_o   = write ? strb : '0;
    pprot_o   = 3'($urandom());
    @(posedge clk_i);
    #(DRIVE_DELAY);

    // access phase
    penable_o = 1'b1;
    waits = 0;
    forever begin
      @(posedge clk_i);
      if (pready_i === 1'b1) break;
      if (pready_i !== 1'b0) fail("pready unknown in access phase");
      waits++;
      if (waits > max_wait) begin
        fail($sformatf("no pready after %0d wait states at 0x%03h", waits - 1, addr));
        break;
      end
    end
    rdata  = prdata_i;
    slverr = pslverr_i;
    if (slverr === 1'bx || slverr === 1'bz) fail($sformatf("pslverr unknown at 0x%03h", addr));
    if (!write && !slverr && $isunknown(rdata))
      fail($sformatf("prdata unknown at 0x%03h: %h", addr, rdata));
    if (expected_waits >= 0 && waits != expected_waits && waits <= max_wait)
      fail($sformatf("%0d wait states at 0x%03h, expected %0d", waits, addr, expected_waits));
    waits_seen += waits;
    transfers++;

    #(DRIVE_DELAY);
    psel_o    = 1'b0;
    penable_o = 1'b0;
    end_time  = $time;
    if (!quiet)
      $display(
          "apb %s 0x%03h %08h strb %h err %0b waits %0d",
          write ? "W" : "R",
          addr,
          write ? data : rdata,
          strb,
          slverr,
          waits
      );
  endtask

  task automatic write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                       input logic [STRB_W-1:0] strb = '1);
    logic [DATA_W-1:0] rdata;
    logic slverr;
    transfer(1'b1, addr, data, strb, rdata, slverr);
    if (slverr !== 1'b0) fail($sformatf("write 0x%03h = %08h got pslverr", addr, data));
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data);
    logic slverr;
    transfer(1'b0, addr, '0, '0, data, slverr);
    if (slverr !== 1'b0) fail($sformatf("read 0x%03h got pslverr", addr));
  endtask

  task automatic read_check(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] expected,
                            input logic [DATA_W-1:0] mask = '1, input string what = "");
    logic [DATA_W-1:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf(
           "read 0x%03h %s: got %08h expected %08h mask %08h", addr, what, data, expected, mask));
  endtask

  task automatic expect_slverr(input bit is_write, input logic [ADDR_W-1:0] addr,
                               input logic [DATA_W-1:0] data = '0,
                               input logic [STRB_W-1:0] strb = '1);
    logic [DATA_W-1:0] rdata;
    logic slverr;
    transfer(is_write, addr, data, strb, rdata, slverr);
    if (slverr !== 1'b1)
      fail($sformatf("%s 0x%03h expected pslverr, got %b", is_write ? "write" : "read", addr, slverr
           ));
  endtask

  // Marks this moment as just after a clock edge, so the next transfer
  // starts its setup phase at once.
  function automatic void at_edge();
    end_time = $time;
  endfunction

  // Park the bus so that a following transfer starts from idle
  task automatic idle(input int unsigned cycles = 1);
    repeat (cycles) @(posedge clk_i);
  endtask

  // Protocol checks on the master side
  logic              psel_q;
  logic              penable_q;
  logic              pready_q;
  logic              pwrite_q;
  logic [ADDR_W-1:0] paddr_q;
  logic [DATA_W-1:0] pwdata_q;
  logic [STRB_W-1:0] pstrb_q;

  always @(posedge clk_i) begin
    // The first edge is skipped, since the start state is random until it.
    if (cycle > 0) begin
      if (rst_ni === 1'b0 && pready_i !== 1'b0) fail("pready not low in reset");
      if (rst_ni === 1'b1 && psel_o && penable_o && $isunknown(pready_i)) fail("pready unknown");
      if (penable_o && !psel_o) fail("penable without psel");
      if (psel_q && !penable_q && !(psel_o && penable_o)) fail("setup not followed by access");
      if (psel_q && penable_q && pready_q !== 1'b1) begin
        if (!(psel_o && penable_o)) fail("access dropped before pready");
        if (paddr_o !== paddr_q || pwrite_o !== pwrite_q || pwdata_o !== pwdata_q ||
            pstrb_o !== pstrb_q)
          fail("address or data changed in a wait state");
      end
    end
    psel_q    <= psel_o;
    penable_q <= penable_o;
    pready_q  <= pready_i;
    pwrite_q  <= pwrite_o;
    paddr_q   <= paddr_o;
    pwdata_q  <= pwdata_o;
    pstrb_q   <= pstrb_o;
  end

endmodule
