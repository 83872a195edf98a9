// =============================================================================
// sgof_ram_sp.sv : single-port RAM wrapper
// =============================================================================

// One access per cycle, read data one cycle after an enabled read. No write
// mask. With SGOF_MACROS defined, arrays over 4,096 bits are built from the
// platform's fakeram macros, and smaller ones stay as flops.
module sgof_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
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
      if (en_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem[addr_i];
        end
      end
    end

  end else if (Depth <= 256) begin : g_macro_256

    // 256-deep macros, 64-bit slices
    localparam int unsigned Slices = (Width + 63) / 64;
    logic [Slices*64-1:0] wide_wdata;
    logic [Slices*64-1:0] wide_rdata;
    logic [7:0] macro_addr;

    assign wide_wdata = {{(Slices * 64 - Width) {1'b0}}, wdata_i};
    assign macro_addr = 8'(addr_i);
    assign rdata_o    = wide_rdata[Width-1:0];

    for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
      fakeram_256x64 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wide_wdata[slice*64+:64]),
          .rd_out (wide_rdata[slice*64+:64])
      );
    end

  end else begin : g_macro_2048

    // 2048-deep macros, 39-bit slices
    localparam int unsigned Slices = (Width + 38) / 39;
    logic [Slices*39-1:0] wide_wdata;
    logic [Slices*39-1:0] wide_rdata;
    logic [10:0] macro_addr;

    assign wide_wdata = {{(Slices * 39 - Width) {1'b0}}, wdata_i};
    assign macro_addr = 11'(addr_i);
    assign rdata_o    = wide_rdata[Width-1:0];

    for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wide_wdata[slice*39+:39]),
          .rd_out (wide_rdata[slice*39+:39])
      );
    end

  end

endmodule
