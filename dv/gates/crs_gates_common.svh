  // CLOCK AND RESET
  reg     clk = 1'b0;
  reg     rst_n = 1'b0;

  integer errors = 0;
  integer cycle = 0;
  integer seed = 1;

  always #1.5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  task release_reset;
    begin
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      repeat (RESET_CYCLES) @(posedge clk);
      rst_n <= 1'b1;
    end
  endtask

  // The low bits of $random repeat with a short period, so every draw takes its top bits.
  function integer draw(input integer range);
    draw = ({$random(seed)} >> 16) % range;
  endfunction

  // RESULT
  task finish_test(input passed);
    begin
      if (passed) $display("TEST PASSED %0s", TEST_NAME);
      else $display("TEST FAILED %0s", TEST_NAME);
      $finish;
    end
  endtask

  // WATCHDOG
  always @(negedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog at cycle %0d", cycle);
      finish_test(1'b0);
    end
  end
