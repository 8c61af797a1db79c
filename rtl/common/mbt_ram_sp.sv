// Single-port RAM wrapper. Arrays over 4,096 bits map to an ASAP7 macro when
// MBT_RAM_MACROS is defined, smaller ones stay in flops. Read data appear one
// clock after a read access and are undefined after a write.
module mbt_ram_sp #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 36,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              ce_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  `include "mbt_assert.svh"



`ifdef MBT_RAM_MACROS
  localparam bit UseMacros = 1'b1;
`else
  localparam bit UseMacros = 1'b0;
`endif
  localparam int unsigned Bits = DEPTH * WIDTH;

  if (UseMacros && Bits > 4096) begin : g_macro
`ifdef MBT_RAM_MACROS
    if (DEPTH <= 2048 && WIDTH <= 39) begin : g_2048x39
      logic [38:0] macro_rdata;
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(11'(addr_i)),
          .wd_in  (39'(wdata_i)),
          .rd_out (macro_rdata)
      );
      assign rdata_o = macro_rdata[WIDTH-1:0];
    end else if (DEPTH <= 128 && WIDTH <= 64) begin : g_128x64
      logic [63:0] macro_rdata;
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(7'(addr_i)),
          .wd_in  (64'(wdata_i)),
          .rd_out (macro_rdata)
      );
      assign rdata_o = macro_rdata[WIDTH-1:0];
    end else if (DEPTH <= 256 && WIDTH <= 64) begin : g_256x64
      logic [63:0] macro_rdata;
      fakeram_256x64 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(8'(addr_i)),
          .wd_in  (64'(wdata_i)),
          .rd_out (macro_rdata)
      );
      assign rdata_o = macro_rdata[WIDTH-1:0];
    end else begin : g_none
      $error("mbt_ram_sp: no macro fits %0d x %0d", DEPTH, WIDTH);
    end
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (ce_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (ce_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  address_in_range_a :
  assert property (@(posedge clk_i) ce_i |-> (32'(addr_i) < DEPTH))
  else $error("mbt_ram_sp: address %0d out of range", addr_i);
`endif

endmodule
