// =============================================================================
// tb_sgof_recip.sv : reciprocal unit testbench
// =============================================================================

module tb_sgof_recip;

  import sgof_pkg::*;
  import sgof_recip_ref_pkg::*;

  localparam int unsigned Latency = 8;
  localparam longint DenomMax = (64'sd1 <<< DenomW) - 1;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;
  longint max_cycles;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                 clear;
  logic                 valid_in;
  logic [   DenomW-1:0] denom;
  logic                 valid_out;
  logic [RecipExpW-1:0] exponent;
  logic [RecipManW-1:0] mantissa;

  sgof_recip dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(clear),
      .valid_i(valid_in),
      .denom_i(denom),
      .valid_o(valid_out),
      .exp_o  (exponent),
      .man_o  (mantissa)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  typedef struct {
    longint denom;
    int     exponent;
    int     mantissa;
    longint cycle;
  } expect_t;

  expect_t pending           [$];
  longint  issued = 0;
  longint  checked = 0;
  longint  dropped = 0;
  real     worst_error = 0.0;
  longint  worst_denom = 0;

  // Results leave before the inputs of the same edge are queued, so that a
  // clear drops only what is still in flight.
  always @(posedge clk) begin
    if (rst_n && valid_out) begin
      expect_t item;
      real     error;
      if (pending.size() == 0) begin
        $fatal(1, "output without a pending input at cycle %0d", cycle);
      end
      item = pending.pop_front();
      if (cycle - item.cycle != longint'(Latency)) begin
        $fatal(1, "D=%0d: latency %0d, expected %0d", item.denom, cycle - item.cycle, Latency);
      end
      if (int'(exponent) != item.exponent || int'(mantissa) != item.mantissa) begin
        $fatal(1, "D=%0d: got e=%0d m=%0d, expected e=%0d m=%0d", item.denom, exponent, mantissa,
               item.exponent, item.mantissa);
      end
      error = real'(longint'(1024 + int'(mantissa)) * item.denom) / real'(64'sd1 <<< (int'(exponent) + 11))
          - 1.0;
      if (error < 0.0) begin
        error = -error;
      end
      if (error > worst_error) begin
        worst_error = error;
        worst_denom = item.denom;
      end
      checked++;
    end
    if (rst_n && clear) begin
      dropped += longint'(pending.size());
      pending.delete();
    end else if (rst_n && valid_in) begin
      expect_t item;
      item.denom = longint'(denom);
      recip_ref(item.denom, item.exponent, item.mantissa);
      item.cycle = cycle;
      pending.push_back(item);
      issued++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic int unsigned name_hash(input string name);
    int unsigned hash;
    hash = 32'h811c_9dc5;
    for (int index = 0; index < name.len(); index++) begin
      hash = (hash ^ int'(name[index])) * 32'h0100_0193;
    end
    return hash;
  endfunction

  task automatic drive(input longint value);
    valid_in <= 1'b1;
    denom    <= DenomW'(value);
    @(posedge clk);
    valid_in <= 1'b0;
  endtask

  function automatic longint random_denom();
    longint value;
    int     top;
    // Half uniform over the range, half with a random exponent
    if ($urandom_range(1, 0) == 0) begin
      value = {$urandom, $urandom} % DenomMax + 1;
    end else begin
      top   = $urandom_range(DenomW - 1, 0);
      value = (64'sd1 <<< top) | ({$urandom, $urandom} & ((64'sd1 <<< top) - 1));
    end
    return value;
  endfunction

  string  seed_name;
  longint exhaustive_max;
  int     random_count;
  int     gap_count;

  initial begin
    if (!$value$plusargs("seed=%s", seed_name)) begin
      seed_name = "barn_owl";
    end
    if (!$value$plusargs("exhaustive_max=%d", exhaustive_max)) begin
      exhaustive_max = 64'sd1 <<< 20;
    end
    if (!$value$plusargs("random_count=%d", random_count)) begin
      random_count = 200000;
    end
    if (!$value$plusargs("gap_count=%d", gap_count)) begin
      gap_count = 20000;
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 3000000;
    end
    void'($urandom(name_hash(seed_name)));

    rst_n    = 1'b0;
    clear    = 1'b0;
    valid_in = 1'b0;
    denom    = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Every D from 1 up, back to back
    for (longint value = 1; value <= exhaustive_max; value++) begin
      valid_in <= 1'b1;
      denom    <= DenomW'(value);
      @(posedge clk);
    end
    valid_in <= 1'b0;

    // Powers of two and their neighbours
    for (int power = 0; power < DenomW; power++) begin
      for (longint offset = -1; offset <= 1; offset++) begin
        longint value;
        value = (64'sd1 <<< power) + offset;
        if (value >= 1 && value <= DenomMax) begin
          valid_in <= 1'b1;
          denom    <= DenomW'(value);
          @(posedge clk);
        end
      end
    end
    valid_in <= 1'b1;
    denom    <= DenomW'(DenomMax);
    @(posedge clk);

    // Random values, back to back
    for (int index = 0; index < random_count; index++) begin
      valid_in <= 1'b1;
      denom    <= DenomW'(random_denom());
      @(posedge clk);
    end
    valid_in <= 1'b0;

    // Random gaps, with a clear in the middle
    for (int index = 0; index < gap_count; index++) begin
      if (index == gap_count / 2) begin
        clear <= 1'b1;
        @(posedge clk);
        clear <= 1'b0;
      end
      valid_in <= ($urandom_range(3, 0) != 0);
      denom    <= DenomW'(random_denom());
      @(posedge clk);
    end
    valid_in <= 1'b0;

    repeat (Latency + 4) @(posedge clk);

    if (pending.size() != 0) begin
      $fatal(1, "%0d results never came out", pending.size());
    end
    if (checked + dropped != issued || checked < exhaustive_max + longint'(random_count)) begin
      $fatal(1, "issued %0d, checked %0d, dropped at clear %0d", issued, checked, dropped);
    end
    if (dropped == 0) begin
      $fatal(1, "the clear dropped nothing, so it was not exercised");
    end
    $display("info: %0d results checked, %0d dropped by the clear", checked, dropped);
    $display("info: worst relative error %0.3f * 2^-11 at D=%0d", worst_error * 2048.0, worst_denom);
    $display("TB PASS");
    $finish;
  end

endmodule
