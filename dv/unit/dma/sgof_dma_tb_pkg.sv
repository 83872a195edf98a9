// =============================================================================
// sgof_dma_tb_pkg.sv : shared memory image for the DMA testbench
// =============================================================================

package sgof_dma_tb_pkg;

  // Bytes written by the memory model. Every other byte reads as pattern().
  byte unsigned image[longint unsigned];

  function automatic byte unsigned pattern(longint unsigned addr);
    int unsigned mixed;
    mixed = 32'(addr) ^ (32'(addr) >> 13) ^ 32'(addr >> 32);
    mixed = mixed * 32'h9E37_79B1;
    return byte'(mixed >> 24);
  endfunction

  function automatic byte unsigned peek(longint unsigned addr);
    if (image.exists(addr)) begin
      return image[addr];
    end
    return pattern(addr);
  endfunction

  function automatic void poke(longint unsigned addr, byte unsigned value);
    image[addr] = value;
  endfunction

  function automatic logic [127:0] peek_beat(longint unsigned addr);
    logic [127:0] beat;
    for (int lane = 0; lane < 16; lane++) begin
      beat[8*lane+:8] = peek(addr + longint'(lane));
    end
    return beat;
  endfunction

endpackage
