// Retirement sequencer with free mesh acknowledges and drained bits

module fv_retire
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter  int unsigned COLS  = 2,
  parameter  int unsigned ROWS  = 2,
  localparam int unsigned TILES = COLS * ROWS
) (
  input logic                     clk_i,
  input logic         [TILES-1:0] retire_req_i,
  input logic         [TILES-1:0] req_retire_ack_i,
  input tile_status_t [TILES-1:0] req_status_i,
  input logic         [TILES-1:0] rsp_retire_ack_i,
  input tile_status_t [TILES-1:0] rsp_status_i,
  input ni_idle_t     [TILES-1:0] idle_i
);

  logic             started_q = 1'b0;
  logic             rst_ni;
  logic [TILES-1:0] retire_ack;
  logic [TILES-1:0] req_retire_req;
  logic [TILES-1:0] rsp_retire_req;
  logic [TILES-1:0] retire_req_q;
  logic [TILES-1:0] req_ack_q;
  logic [TILES-1:0] rsp_ack_q;
  logic [TILES-1:0] req_disabled_q;
  logic [TILES-1:0] req_disabled;

  // Hold reset in the first cycle only
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  bk_retire_seq #(
    .COLS(COLS),
    .ROWS(ROWS)
  ) u_retire_seq (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .retire_req_i    (retire_req_i),
    .retire_ack_o    (retire_ack),
    .req_retire_req_o(req_retire_req),
    .req_retire_ack_i(req_retire_ack_i),
    .req_status_i    (req_status_i),
    .rsp_retire_req_o(rsp_retire_req),
    .rsp_retire_ack_i(rsp_retire_ack_i),
    .rsp_status_i    (rsp_status_i),
    .idle_i          (idle_i)
  );

  fv_retire_check #(
    .TILES(TILES)
  ) u_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .retire_req_i    (retire_req_i),
    .retire_ack_o    (retire_ack),
    .req_retire_req_o(req_retire_req),
    .req_retire_ack_i(req_retire_ack_i),
    .req_status_i    (req_status_i),
    .rsp_retire_req_o(rsp_retire_req),
    .rsp_retire_ack_i(rsp_retire_ack_i),
    .idle_i          (idle_i)
  );

  for (genvar t = 0; t < TILES; t++) begin : g_disabled
    assign req_disabled[t] = req_status_i[t].disabled;
  end

  always_ff @(posedge clk_i) begin
    retire_req_q   <= retire_req_i;
    req_ack_q      <= req_retire_ack_i;
    rsp_ack_q      <= rsp_retire_ack_i;
    req_disabled_q <= req_disabled;
  end

  // Keep the requests and acknowledges as levels, as the mesh specification
  // gives them. A mesh acknowledges only a raised request, after the tile is
  // disabled, and disables tiles only while a request waits for its
  // acknowledge.
  always_comb begin
    if (!rst_ni) begin
      assume (req_retire_ack_i == '0 && rsp_retire_ack_i == '0 && req_disabled == '0);
    end else begin
      assume ((retire_req_q & ~retire_req_i) == '0);
      assume ((req_ack_q & ~req_retire_ack_i) == '0 && (rsp_ack_q & ~rsp_retire_ack_i) == '0);
      assume ((req_retire_ack_i & ~(req_retire_req & req_disabled)) == '0);
      assume ((rsp_retire_ack_i & ~rsp_retire_req) == '0);
      assume ((req_disabled_q & ~req_disabled) == '0);
      assume (req_disabled == req_disabled_q || (req_retire_req & ~req_retire_ack_i) != '0);
    end
  end

endmodule
