// =============================================================================
// sgof_recip_ref_pkg.sv : behavioral reciprocal reference for testbenches
// =============================================================================

// Written from the algorithm document, section 3.4, with plain integer
// arithmetic. It shares no code with the RTL.
package sgof_recip_ref_pkg;

  function automatic longint seed_ref(input int index);
    longint divisor;
    divisor = 129 + 2 * index;
    return ((64'sd1 <<< 20) + divisor) / (2 * divisor);
  endfunction

  function automatic void recip_ref(input longint denom, output int exponent, output int mantissa);
    longint norm;
    longint index;
    longint q;
    longint y0;
    longint p;
    longint d;
    longint y1;
    longint s;
    exponent = 0;
    for (int position = 0; position < 26; position++) begin
      if (denom[position]) begin
        exponent = position;
      end
    end
    norm = denom << (25 - exponent);
    index = (norm >> 19) & 63;
    q = norm >> 10;
    y0 = seed_ref(int'(index));
    p = q * y0;
    d = ((64'sd1 <<< 28) - p) >>> 11;
    y1 = y0 * d;
    s = (y1 + (64'sd1 <<< 16)) >>> 17;
    if (s < 1024) begin
      s = 1024;
    end
    if (s > 2047) begin
      s = 2047;
    end
    mantissa = int'(s - 1024);
  endfunction

endpackage
