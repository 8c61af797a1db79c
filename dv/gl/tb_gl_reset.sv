// Synthesized netlist started from unknown register values through reset
module tb_gl_reset;
  import mbt_pkg::*;

  localparam time PERIOD = 1667ps;
  localparam int unsigned RESET_CLOCKS = 16;
  localparam int unsigned TRAFFIC_CLOCKS = 4000;
  localparam logic [31:0] ID_VALUE = 32'h4D42_5452;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        adc_valid = 1'b0;
  adc_word_t [CHANNELS-1:0] adc_data = '0;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        tvalid;
  logic        tready = 1'b1;
  logic [63:0] tdata;
  logic        tlast;
  logic        pps = 1'b0;
  logic        checking = 1'b0;
  int unsigned errors = 0;

  always #(PERIOD / 2) clk = ~clk;

  mbt_top_gates u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .adc_valid_i    (adc_valid),
      .adc_data_i     (adc_data),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tlast_o (tlast),
      .pps_i          (pps)
  );

  mbt_apb_master u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  // Control outputs and the state behind them
  // The block ports are those of the kept modules in the netlist, so they
  // are the outputs of the sequencer state, the FIFO level and the reset
  // synchronizer.
  wire [2:0] seq_state = u_dut.u_sequencer.state_o;
  wire [7:0] fifo_level = u_dut.u_output.fifo_level_o;
  wire       internal_reset = u_dut.u_reset_sync.rst_no;

  always @(posedge clk) begin
    if (checking) begin
      assert (!$isunknown({pready, pslverr, tvalid, tlast}))
      else begin
        errors++;
        $error("control output unknown: pready %b pslverr %b tvalid %b tlast %b",
               pready, pslverr, tvalid, tlast);
      end
      assert (!$isunknown({seq_state, fifo_level, internal_reset}))
      else begin
        errors++;
        $error("state unknown: sequencer %b FIFO level %b reset %b", seq_state, fifo_level,
               internal_reset);
      end
      assert (!(tvalid && $isunknown(tdata)))
      else begin
        errors++;
        $error("record word unknown while tvalid is high");
      end
    end
  end

  // Reset is asserted before the first edge, so it is the only thing
  // that can make the registers known
  initial begin
    logic [31:0] data;
    logic        slverr;

    repeat (2) @(posedge clk);
    #(PERIOD / 4) checking = 1'b1;
    repeat (RESET_CLOCKS) @(posedge clk);
    assert (!pready && !tvalid && internal_reset === 1'b0)
    else begin
      errors++;
      $error("outputs active in reset");
    end
    rst_n <= 1'b1;

    // ADC traffic with the receiver idle
    fork
      for (int i = 0; i < TRAFFIC_CLOCKS; i++) begin
        @(posedge clk);
        adc_valid <= (i % 4) == 0;
        adc_data  <= {$urandom(), $urandom()};
      end
      begin
        repeat (8) @(posedge clk);
        u_apb.transfer(1'b0, 12'h000, '0, '0, data, slverr);
        assert (data === ID_VALUE && slverr === 1'b0)
        else begin
          errors++;
          $error("ID read %08h, error %b", data, slverr);
        end
        u_apb.transfer(1'b0, 12'h010, '0, '0, data, slverr);
        assert (!$isunknown(data) && slverr === 1'b0)
        else begin
          errors++;
          $error("STATUS read %08h, error %b", data, slverr);
        end
        u_apb.transfer(1'b0, 12'h02C, '0, '0, data, slverr);
        assert (slverr === 1'b1)
        else begin
          errors++;
          $error("no error on an unmapped read");
        end
      end
    join
    repeat (16) @(posedge clk);

    if (errors == 0 && u_apb.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, %0d bus errors", errors, u_apb.errors);
    $finish;
  end

endmodule
