// =============================================================================
// sgof_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

// Read data one cycle after an enabled read. A read of the address written in
// the same cycle returns the old word. With SGOF_MACROS defined, arrays over
// 4,096 bits are built from the platform's 128x64 register files, banked over
// depth.
module sgof_ram_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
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

`ifdef SGOF_MACROS
  localparam bit UseMacro = (Depth * Width) > 4096;
`else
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

    // 128-deep register files: 64-bit slices, banks over depth
    localparam int unsigned Slices = (Width + 63) / 64;
    localparam int unsigned Banks = (Depth + 127) / 128;
    localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;

    logic [Slices*64-1:0] wide_wdata;
    logic [Banks-1:0][Slices*64-1:0] bank_rdata;
    logic [BankW-1:0] write_bank;
    logic [BankW-1:0] read_bank;
    logic [BankW-1:0] read_bank_q;

    assign wide_wdata = {{(Slices * 64 - Width) {1'b0}}, wdata_i};
    assign write_bank = BankW'(32'(waddr_i) >> 7);
    assign read_bank  = BankW'(32'(raddr_i) >> 7);

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_bank_q <= read_bank;
      end
    end

    assign rdata_o = bank_rdata[read_bank_q][Width-1:0];

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .wen_in   (we_i && (write_bank == BankW'(bank))),
            .waddr_in (7'(waddr_i)),
            .wdata_in (wide_wdata[slice*64+:64]),
            .wmask_in ({64{1'b1}}),
            .ren_in   (re_i && (read_bank == BankW'(bank))),
            .raddr_in (7'(raddr_i)),
            .rdata_out(bank_rdata[bank][slice*64+:64])
        );
      end
    end

  end

endmodule
