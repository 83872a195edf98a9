// =============================================================================
// sgof_ram_tiling_tb.sv : macro tilings of the RAM wrappers against arrays
// =============================================================================

// Inputs change just after the rising edge, because the macro models sample
// them on the falling edge.
module sgof_ram_tiling_tb;

  localparam int unsigned Shapes = 16;
  localparam int unsigned ShapeDepth[Shapes] = '{
      640,
      640,
      640,
      960,
      960,
      320,
      480,
      160,
      160,
      80,
      80,
      40,
      64,
      256,
      120,
      16
  };
  localparam int unsigned ShapeWidth[Shapes] = '{
      128,
      36,
      64,
      128,
      36,
      24,
      64,
      128,
      36,
      24,
      64,
      24,
      128,
      128,
      24,
      8
  };
  localparam int unsigned Pairs = 7;
  localparam int unsigned PairDepth[Pairs] = '{128, 128, 256, 32, 64, 200, 16};
  localparam int unsigned PairWidth[Pairs] = '{128, 88, 64, 144, 129, 70, 8};
  localparam int unsigned Cycles = 20000;

  logic clk;
  int unsigned errors;
  int unsigned reads;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar shape = 0; shape < Shapes; shape++) begin : g_shape
    localparam int unsigned Depth = ShapeDepth[shape];
    localparam int unsigned Width = ShapeWidth[shape];
    localparam int unsigned AddrW = $clog2(Depth);

    logic              en;
    logic              we;
    logic [ AddrW-1:0] addr;
    logic [ Width-1:0] wdata;
    logic [ Width-1:0] rdata;
    logic [ Width-1:0] expect_data;
    logic              expect_valid;
    logic [ Width-1:0] model        [Depth];
    logic [Width+31:0] random_word;

    sgof_ram_sp #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk),
        .en_i   (en),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );

    initial begin
      en           = 1'b0;
      we           = 1'b0;
      addr         = '0;
      wdata        = '0;
      expect_valid = 1'b0;

      // Fill every word
      for (int unsigned word = 0; word < Depth; word++) begin
        @(posedge clk);
        #1;
        en   = 1'b1;
        we   = 1'b1;
        addr = AddrW'(word);
        for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
          random_word[bit_index+:32] = $urandom;
        end
        wdata = random_word[Width-1:0];
        model[word] = wdata;
      end

      // Random reads and writes, read data checked every cycle after a read
      for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
        @(posedge clk);
        #1;
        if (expect_valid && rdata !== expect_data) begin
          errors++;
          if (errors < 10) begin
            $display("ram_tiling: %0dx%0d read %h expected %h", Depth, Width, rdata, expect_data);
          end
        end
        en   = ($urandom % 4) != 0;
        we   = ($urandom % 3) == 0;
        addr = AddrW'($urandom % Depth);
        for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
          random_word[bit_index+:32] = $urandom;
        end
        wdata = random_word[Width-1:0];
        if (en && we) begin
          model[addr] = wdata;
        end
        if (en && !we) begin
          expect_data  = model[addr];
          expect_valid = 1'b1;
          reads++;
        end
      end
    end
  end

  for (genvar pair = 0; pair < Pairs; pair++) begin : g_pair
    localparam int unsigned Depth = PairDepth[pair];
    localparam int unsigned Width = PairWidth[pair];
    localparam int unsigned AddrW = $clog2(Depth);

    logic              we;
    logic              re;
    logic [ AddrW-1:0] waddr;
    logic [ AddrW-1:0] raddr;
    logic [ Width-1:0] wdata;
    logic [ Width-1:0] rdata;
    logic [ Width-1:0] expect_data;
    logic              expect_valid;
    logic [ Width-1:0] model        [Depth];
    logic [Width+31:0] random_word;

    sgof_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );

    initial begin
      we           = 1'b0;
      re           = 1'b0;
      waddr        = '0;
      raddr        = '0;
      wdata        = '0;
      expect_valid = 1'b0;

      // Fill every word
      for (int unsigned word = 0; word < Depth; word++) begin
        @(posedge clk);
        #1;
        we    = 1'b1;
        waddr = AddrW'(word);
        for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
          random_word[bit_index+:32] = $urandom;
        end
        wdata       = random_word[Width-1:0];
        model[word] = wdata;
      end

      // Random reads and writes, a read of the word written in the same cycle included
      for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
        @(posedge clk);
        #1;
        if (expect_valid && rdata !== expect_data) begin
          errors++;
          if (errors < 10) begin
            $display("ram_tiling: 1r1w %0dx%0d read %h expected %h", Depth, Width, rdata, expect_data);
          end
        end
        we    = ($urandom % 2) != 0;
        re    = ($urandom % 3) != 0;
        waddr = AddrW'($urandom % Depth);
        raddr = (($urandom % 8) == 0) ? waddr : AddrW'($urandom % Depth);
        for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
          random_word[bit_index+:32] = $urandom;
        end
        wdata = random_word[Width-1:0];
        if (re) begin
          expect_data  = model[raddr];
          expect_valid = 1'b1;
          reads++;
        end
        if (we) begin
          model[waddr] = wdata;
        end
      end
    end
  end

  initial begin
    errors = 0;
    reads  = 0;
    void'($urandom(32'h7A11_0001));
    repeat (Cycles + 1100) @(posedge clk);
    if (errors == 0 && reads > (Shapes + Pairs) * Cycles / 4) begin
      $display("ram_tiling: passed, %0d shapes, %0d reads", Shapes + Pairs, reads);
      $display("TB PASS");
    end else begin
      $display("ram_tiling: FAILED, %0d errors in %0d reads", errors, reads);
    end
    $finish;
  end

endmodule
