// =============================================================================
// sgof_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

// Read data one cycle after an enabled read, held until the next read. A read
// of the address written in the same cycle returns the old word. With
// SGOF_MACROS defined, the array is tiled from the platform's register-file
// macros with the least area, banked over depth and sliced over width. An
// array of at most 4,096 bits stays in flops when that is smaller.
module sgof_ram_1r1w #(
    parameter  int unsigned Depth = 128,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  // ---------------------------------------------------------------------------
  // Macro table
  // ---------------------------------------------------------------------------
  // Outline areas from the ASAP7 LEF files in 0.001 um2, deepest first so that
  // every bank base is a multiple of its own depth
  localparam int unsigned Kinds = 3;
  localparam int unsigned NoKind = Kinds;

  localparam int unsigned KindDepth[Kinds] = '{128, 64, 32};
  localparam int unsigned KindWidth[Kinds] = '{64, 64, 46};
  localparam int unsigned KindArea[Kinds] = '{
      280896,  // fakeregfile_128x64
      234080,  // fakeregfile_64x64
      102144  // fakeregfile_32x46
  };

  // ---------------------------------------------------------------------------
  // Tiling plan
  // ---------------------------------------------------------------------------
  // Depth is searched in steps of the shallowest macro. The cost is the area
  // with the macro count below it, so that a tie goes to fewer macros. A plan
  // holds the cost in its low 64 bits, then the number of banks of each kind.
  localparam int unsigned Step = 32;
  localparam int unsigned Steps = (Depth + Step - 1) / Step;
  localparam int unsigned CountW = 8;
  localparam int unsigned PlanW = 64 + Kinds * CountW;
  localparam int unsigned TieW = 10;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned slices_of(int unsigned kind);
    return (Width + KindWidth[kind] - 1) / KindWidth[kind];
  endfunction

  function automatic logic [PlanW-1:0] plan();
    longint unsigned             cost      [Steps+1];
    int unsigned                 pick      [Steps+1];
    int unsigned                 rest;
    int unsigned                 left;
    longint unsigned             bank_cost;
    logic            [PlanW-1:0] result;

    cost[0] = 0;
    pick[0] = NoKind;
    for (int unsigned steps = 1; steps <= Steps; steps++) begin
      cost[steps] = '1;
      pick[steps] = NoKind;
      for (int unsigned kind = 0; kind < Kinds; kind++) begin
        rest      = (steps > KindDepth[kind] / Step) ? steps - KindDepth[kind] / Step : 0;
        bank_cost = (longint'(slices_of(kind)) * KindArea[kind] << TieW) + longint'(slices_of(kind));
        if (cost[rest] + bank_cost < cost[steps]) begin
          cost[steps] = cost[rest] + bank_cost;
          pick[steps] = kind;
        end
      end
    end

    result       = '0;
    result[63:0] = cost[Steps];
    left         = Steps;
    while (left > 0) begin
      result[64+pick[left]*CountW+:CountW] += 1'b1;
      left = (left > KindDepth[pick[left]] / Step) ? left - KindDepth[pick[left]] / Step : 0;
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int unsigned plan_count(logic [PlanW-1:0] result, int unsigned kind);
    return int'(result[64+kind*CountW+:CountW]);
  endfunction

  function automatic int unsigned plan_banks(logic [PlanW-1:0] result);
    int unsigned banks;
    banks = 0;
    for (int unsigned kind = 0; kind < Kinds; kind++) begin
      banks += plan_count(result, kind);
    end
    return banks;
  endfunction

  // Kind of a bank, banks in table order
  function automatic int unsigned plan_kind(logic [PlanW-1:0] result, int unsigned bank);
    int unsigned index;
    index = 0;
    for (int unsigned kind = 0; kind < Kinds; kind++) begin
      if (bank < index + plan_count(result, kind)) begin
        return kind;
      end
      index += plan_count(result, kind);
    end
    return NoKind;
  endfunction

  function automatic int unsigned plan_base(logic [PlanW-1:0] result, int unsigned bank);
    int unsigned base;
    base = 0;
    for (int unsigned lower = 0; lower < bank; lower++) begin
      base += KindDepth[plan_kind(result, lower)];
    end
    return base;
  endfunction

  // ---------------------------------------------------------------------------
  // Flops or macros
  // ---------------------------------------------------------------------------
`ifdef SGOF_MACROS
  // DFF with its write select and read multiplexer share, 0.001 um2 per bit
  localparam longint unsigned FlopBitArea = 500;
  localparam int unsigned FlopBitsMax = 4096;

  localparam logic [PlanW-1:0] Plan = plan();
  localparam bit UseMacro = ((Depth * Width) > FlopBitsMax) ||
      ((Plan[63:0] >> TieW) < longint'(Depth * Width) * FlopBitArea);
`else
  localparam logic [PlanW-1:0] Plan = '0;
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_flops

    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem[raddr_i];
      end
    end

  end else begin : g_macro

    localparam int unsigned Banks = plan_banks(Plan);

    logic [Banks-1:0] write_hit;
    logic [Banks-1:0] read_hit;
    logic [Banks-1:0] read_bank_q;
    logic [Width-1:0] bank_rdata  [Banks];
    logic [Width-1:0] read_data;

    // Read select, registered with the read so the output mux follows the macro
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_bank_q <= read_hit;
      end
    end

    always_comb begin
      read_data = '0;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (read_bank_q[bank]) begin
          read_data |= bank_rdata[bank];
        end
      end
    end

    // A macro need not keep its output after the read cycle, so the wrapper
    // holds the last read word itself to keep the flop model's contract.
    logic             read_q;
    logic [Width-1:0] held_q;

    always_ff @(posedge clk_i) begin
      read_q <= re_i;
      if (read_q) begin
        held_q <= read_data;
      end
    end

    assign rdata_o = read_q ? read_data : held_q;

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      localparam int unsigned Kind = plan_kind(Plan, bank);
      localparam int unsigned Base = plan_base(Plan, bank);
      localparam int unsigned MacroW = KindWidth[Kind];
      localparam int unsigned MacroAddrW = $clog2(KindDepth[Kind]);
      localparam int unsigned Slices = slices_of(Kind);

      logic                     macro_we;
      logic                     macro_re;
      logic [   MacroAddrW-1:0] macro_waddr;
      logic [   MacroAddrW-1:0] macro_raddr;
      logic [Slices*MacroW-1:0] wide_wdata;
      /* verilator lint_off UNUSEDSIGNAL */
      logic [Slices*MacroW-1:0] wide_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      assign write_hit[bank]  = (32'(waddr_i) >> MacroAddrW) == (Base >> MacroAddrW);
      assign read_hit[bank]   = (32'(raddr_i) >> MacroAddrW) == (Base >> MacroAddrW);
      assign macro_we         = we_i && write_hit[bank];
      assign macro_re         = re_i && read_hit[bank];
      assign macro_waddr      = MacroAddrW'(waddr_i);
      assign macro_raddr      = MacroAddrW'(raddr_i);
      assign wide_wdata       = (Slices * MacroW)'(wdata_i);
      assign bank_rdata[bank] = wide_rdata[Width-1:0];

      for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
        logic [MacroW-1:0] slice_wdata;
        logic [MacroW-1:0] slice_rdata;

        assign slice_wdata = wide_wdata[slice*MacroW+:MacroW];
        assign wide_rdata[slice*MacroW+:MacroW] = slice_rdata;

        case (Kind)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .wen_in   (macro_we),
                .waddr_in (macro_waddr),
                .wdata_in (slice_wdata),
                .wmask_in ({MacroW{1'b1}}),
                .ren_in   (macro_re),
                .raddr_in (macro_raddr),
                .rdata_out(slice_rdata)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .wen_in   (macro_we),
                .waddr_in (macro_waddr),
                .wdata_in (slice_wdata),
                .wmask_in ({MacroW{1'b1}}),
                .ren_in   (macro_re),
                .raddr_in (macro_raddr),
                .rdata_out(slice_rdata)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .wen_in   (macro_we),
                .waddr_in (macro_waddr),
                .wdata_in (slice_wdata),
                .wmask_in ({MacroW{1'b1}}),
                .ren_in   (macro_re),
                .raddr_in (macro_raddr),
                .rdata_out(slice_rdata)
            );
          end
        endcase
      end
    end

  end

endmodule
