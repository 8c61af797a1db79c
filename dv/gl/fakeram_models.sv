// Simulation models of the ASAP7 RAM macros used by mbt_ram_sp

// One port, read data one clock after a read. The data out are unknown after
// a write, as the RAM wrapper promises nothing there, and a write to an
// unknown address spoils every word.
module mbt_gl_ram #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] memory[DEPTH];

  always @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if (we_in === 1'b1) begin
        if ($isunknown(addr_in)) begin
          foreach (memory[i]) memory[i] <= 'x;
        end else begin
          memory[addr_in] <= wd_in;
        end
        rd_out <= 'x;
      end else if (we_in === 1'b0) begin
        rd_out <= memory[addr_in];
      end else begin
        rd_out <= 'x;
      end
    end else if (ce_in !== 1'b0) begin
      rd_out <= 'x;
    end
  end

endmodule

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);
  mbt_gl_ram #(.DEPTH(2048), .WIDTH(39)) u_ram (.*);
endmodule

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);
  mbt_gl_ram #(.DEPTH(128), .WIDTH(64)) u_ram (.*);
endmodule

module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);
  mbt_gl_ram #(.DEPTH(256), .WIDTH(64)) u_ram (.*);
endmodule
