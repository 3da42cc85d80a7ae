// Netlist reset from unknown state

`timescale 1ns / 1ps

module tb_gate_reset;

  localparam time Period = 1.74ns;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned InitCycles = 12000;
  localparam logic [11:0] CtrlAddr = 12'h004;
  localparam logic [11:0] StatusAddr = 12'h008;
  localparam int unsigned InitBusyBit = 0;

  logic                clk;
  logic                rst_n;
  logic                key_valid;
  logic                key_ready;
  logic        [364:0] key;
  logic                result_valid;
  logic                result_ready;
  logic        [ 36:0] result;
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic        [ 11:0] paddr;
  logic        [ 31:0] pwdata;
  logic        [  3:0] pstrb;
  logic        [  2:0] pprot;
  logic                pready;
  logic        [ 31:0] prdata;
  logic                pslverr;
  logic                irq;

  int unsigned         errors;
  int unsigned         cycle;
  bit                  in_reset;
  bit                  skip_reset;
  bit                  checking;

  fa_acl_top u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .key_valid_i   (key_valid),
      .key_ready_o   (key_ready),
      .key_i         (key),
      .result_valid_o(result_valid),
      .result_ready_i(result_ready),
      .result_o      (result),
      .apb_psel_i    (psel),
      .apb_penable_i (penable),
      .apb_pwrite_i  (pwrite),
      .apb_paddr_i   (paddr),
      .apb_pwdata_i  (pwdata),
      .apb_pstrb_i   (pstrb),
      .apb_pprot_i   (pprot),
      .apb_pready_o  (pready),
      .apb_prdata_o  (prdata),
      .apb_pslverr_o (pslverr),
      .irq_o         (irq)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = ~clk;
  end

  // Report an unknown control output once per signal and cycle
  task automatic expect_known(input string name, input logic [31:0] value);
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 20) begin
        $display("ERROR cycle %0d: %s is unknown (%b)%s", cycle, name, value,
                 in_reset ? " in reset" : "");
      end
    end
  endtask

  // Check the control outputs on every falling edge once the reset has been applied
  always @(negedge clk) begin
    if (checking) begin
      cycle++;
      expect_known("key_ready_o", 32'(key_ready));
      expect_known("result_valid_o", 32'(result_valid));
      expect_known("apb_pready_o", 32'(pready));
      expect_known("apb_pslverr_o", 32'(pslverr));
      expect_known("irq_o", 32'(irq));
      if (in_reset) begin
        expect_known("apb_prdata_o", prdata);
        if (key_ready !== 1'b0 || result_valid !== 1'b0 || pready !== 1'b0 || irq !== 1'b0) begin
          errors++;
          $display("ERROR cycle %0d: an output is high in reset", cycle);
        end
      end
    end
  end

  // Read one register and return its value
  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    @(posedge clk);
    psel   <= 1'b1;
    paddr  <= address;
    pwrite <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    do @(negedge clk); while (pready !== 1'b1);
    data = prdata;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // Write one register
  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    @(posedge clk);
    psel   <= 1'b1;
    paddr  <= address;
    pwrite <= 1'b1;
    pwdata <= data;
    pstrb  <= 4'hf;
    @(posedge clk);
    penable <= 1'b1;
    do @(negedge clk); while (pready !== 1'b1);
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    pstrb   <= '0;
  endtask

  initial begin
    logic [31:0] status;
    int unsigned waited;

    // Hold every input known from time zero, and assert the reset before the first clock edge.
    // The reset falls after time zero, so that the flops' models see its edge.
    skip_reset   = $test$plusargs("skip_reset");
    rst_n        = 1'b1;
    key_valid    = 1'b0;
    key          = '0;
    result_ready = 1'b1;
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
    pstrb        = '0;
    pprot        = '0;
    #(Period / 4);
    if (!skip_reset) begin
      rst_n    = 1'b0;
      in_reset = 1'b1;
    end
    checking = 1'b1;
    $display("Reset for %0d cycles from unknown state%s", ResetCycles,
             skip_reset ? " (skipped)" : "");
    repeat (ResetCycles) @(posedge clk);

    // Release the reset away from the clock edge
    @(negedge clk);
    #(Period / 4);
    rst_n    = 1'b1;
    in_reset = 1'b0;
    $display("Reset released in cycle %0d", cycle);

    // Wait for the initialization walk, reading STATUS as software would
    waited = 0;
    do begin
      repeat (256) @(posedge clk);
      waited += 256;
      apb_read(StatusAddr, status);
      if ($isunknown(status)) begin
        errors++;
        $display("ERROR cycle %0d: STATUS reads %h", cycle, status);
      end else if (waited == 256 && status[InitBusyBit] !== 1'b1) begin
        errors++;
        $display("ERROR cycle %0d: STATUS.INIT_BUSY is clear before the walk can have ended",
                 cycle);
      end
    end while (status[InitBusyBit] !== 1'b0 && waited < InitCycles);
    $display("STATUS %h after %0d cycles", status, waited);
    if (status[InitBusyBit] !== 1'b0) begin
      errors++;
      $display("ERROR: STATUS.INIT_BUSY still set after %0d cycles", waited);
    end

    // Keys must be taken once the walk has ended and CTRL.ENABLE is set
    apb_write(CtrlAddr, 32'h1);
    repeat (4) @(posedge clk);
    if (key_ready !== 1'b1) begin
      errors++;
      $display("ERROR cycle %0d: key_ready_o is %b with CTRL.ENABLE set", cycle, key_ready);
    end

    if (errors == 0) begin
      $display("PASS tb_gate_reset (%0d cycles)", cycle);
    end else begin
      $display("FAIL tb_gate_reset: %0d unknown or wrong outputs", errors);
      $fatal(1, "unknown control outputs");
    end
    $finish;
  end

endmodule
