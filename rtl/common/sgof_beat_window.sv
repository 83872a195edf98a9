// =============================================================================
// sgof_beat_window.sv : beats of a pass that push out an element
// =============================================================================

// Tracks which beats of a pass push an element out of a chain of windowed
// units. The first lead_units_i * (W+1) beats fill the windows, the next W*H
// beats each push out one element, and later beats push out none.
module sgof_beat_window
  import sgof_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            clear_i,
    input  logic            start_i,
    input  logic            enable_i,
    input  logic [     3:0] lead_units_i,
    input  logic [DimW-1:0] width_i,
    input  logic [DimW-1:0] height_i,
    input  logic            beat_i,
    output logic            in_window_o
);

  typedef enum logic [1:0] {
    WindowIdle,
    WindowLead,
    WindowOpen
  } window_state_e;

  window_state_e   state;
  logic [     3:0] lead_unit;
  logic [DimW-1:0] lead_col;
  logic [DimW-1:0] out_x;
  logic [DimW-1:0] out_y;
  logic            lead_last;
  logic            out_last;

  assign lead_last   = (lead_col == width_i) && (lead_unit == lead_units_i - 4'd1);
  assign out_last    = (out_x == width_i - DimW'(1)) && (out_y == height_i - DimW'(1));
  assign in_window_o = (state == WindowOpen);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      state     <= WindowIdle;
      lead_unit <= '0;
      lead_col  <= '0;
      out_x     <= '0;
      out_y     <= '0;
    end else if (start_i) begin
      state     <= !enable_i ? WindowIdle : (lead_units_i == '0) ? WindowOpen : WindowLead;
      lead_unit <= '0;
      lead_col  <= '0;
      out_x     <= '0;
      out_y     <= '0;
    end else if (beat_i) begin
      unique case (state)
        WindowLead: begin
          if (lead_last) begin
            state <= WindowOpen;
          end
          if (lead_col == width_i) begin
            lead_col  <= '0;
            lead_unit <= lead_unit + 4'd1;
          end else begin
            lead_col <= lead_col + DimW'(1);
          end
        end
        WindowOpen: begin
          if (out_last) begin
            state <= WindowIdle;
          end
          if (out_x == width_i - DimW'(1)) begin
            out_x <= '0;
            out_y <= out_y + DimW'(1);
          end else begin
            out_x <= out_x + DimW'(1);
          end
        end
        default: ;
      endcase
    end
  end

endmodule
