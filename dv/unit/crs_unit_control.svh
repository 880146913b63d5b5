// CLOCK AND TEST CONTROL
longint cycle;
bit     running = 1'b1;
string  test_name;
int     seed;
bit     failed;
longint watchdog_cycles = WATCHDOG_CYCLES;

// The clock stops at the verdict so that the verdict stays the last line of the log.
initial begin
  clk = 1'b0;
  while (running) #5 clk = ~clk;
end

always @(posedge clk) cycle <= cycle + 1;

task automatic fail(string reason);
  if (failed) return;
  failed = 1;
  $display("cycle %0d: %s", cycle, reason);
  $display("TEST FAILED %s: %s", test_name, reason);
  running = 1'b0;
endtask

always @(posedge clk) begin
  if (cycle > watchdog_cycles) fail($sformatf("watchdog after %0d cycles", watchdog_cycles));
end
