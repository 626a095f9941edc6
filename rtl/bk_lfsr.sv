// Tie-break LFSR

module bk_lfsr
  import bk_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  coord_t                 coord_i,
  output logic   [NUM_PORTS-1:0] tie_o
);

  logic [          7:0] state_d;
  logic [          7:0] state_q;
  logic                 feedback;
  logic [NUM_PORTS-1:0] tie_q;

  // Taps of x^8 + x^6 + x^5 + x^4 + 1
  assign feedback = state_q[7] ^ state_q[5] ^ state_q[4] ^ state_q[3];

  assign state_d  = {state_q[6:0], feedback};

  // Mix in the coordinates so that neighbors decorrelate. The tie bits are
  // registered after the mix, which keeps coord_i off the selection path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= 8'h01;
      tie_q   <= '0;
    end else begin
      state_q <= state_d;
      tie_q   <= state_d[NUM_PORTS-1:0] ^ {1'b0, coord_i.x} ^ {coord_i.y, 1'b0};
    end
  end

  assign tie_o = tie_q;

  a_never_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != '0)
  else $error("bk_lfsr: stuck at zero");

endmodule

