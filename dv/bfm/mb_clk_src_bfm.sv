module mb_clk_src_bfm #(
    parameter real PERIOD_NS = 10.0,
    parameter bit IS_PLL = 1'b0
) (
    output logic clk_o,
    output logic lock_o
);

  // SETTINGS
  real period_ns = PERIOD_NS;
  real startup_ns = 0.0;  // enable to first edge
  real lock_ns = 0.0;  // first edge to lock, PLLs only
  bit is_pll = IS_PLL;

  // STATE
  bit running;
  int unsigned edges;  // rising edges since the last start
  int unsigned generation;  // bumps on every stop or start so stale loops give up
  int unsigned seen_generation;

  initial begin
    clk_o  = 1'b0;
    lock_o = 1'b0;
  end

  // configure(period_ns, startup_ns, lock_ns, is_pll): takes effect at the next start
  task automatic configure(input real period, input real startup = 0.0, input real lock = 0.0,
                           input bit pll = IS_PLL);
    period_ns = period;
    startup_ns = startup;
    lock_ns = lock;
    is_pll = pll;
  endtask

  // start(): after startup_ns the clock runs; lock follows lock_ns later
  task automatic start();
    generation++;
    running = 1'b1;
    edges   = 0;
  endtask

  // set_period(period_ns): drift or step without stopping
  task automatic set_period(input real period);
    period_ns = period;
  endtask

  // stop(): clock held low from the next falling edge, lock drops at once
  task automatic stop();
    generation++;
    running = 1'b0;
    lock_o  = 1'b0;
  endtask

  // set_lock(value): force the lock output, for late or lost lock
  task automatic set_lock(input bit value);
    lock_o = value;
  endtask

  // GENERATOR
  always begin
    int unsigned my_generation;
    wait (running && generation != seen_generation);
    my_generation   = generation;
    seen_generation = generation;
    if (startup_ns > 0.0) #(startup_ns);
    fork
      begin
        if (is_pll && generation == my_generation) begin
          if (lock_ns > 0.0) #(lock_ns);
          if (generation == my_generation && running) lock_o = 1'b1;
        end
      end
    join_none
    while (running && generation == my_generation) begin
      clk_o = 1'b1;
      edges++;
      #(period_ns / 2.0);
      clk_o = 1'b0;
      #(period_ns / 2.0);
    end
    clk_o = 1'b0;
  end

endmodule
