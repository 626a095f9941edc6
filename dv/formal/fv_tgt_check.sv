// Whole response packets and RREADY of the target

module fv_tgt_check
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter int unsigned FLIT_W  = 64,
  parameter int unsigned COUNT_W = 6
) (
  input logic              clk_i,
  input logic              rst_ni,
  input logic              m_arvalid_o,
  input logic              m_arready_i,
  input logic              m_rvalid_i,
  input logic              m_rready_o,
  input logic              m_rlast_i,
  input logic              m_bvalid_i,
  input logic              m_bready_o,
  input logic              rsp_inj_tvalid_o,
  input logic              rsp_inj_tready_i,
  input logic [FLIT_W-1:0] rsp_inj_tdata_o,
  input logic              rsp_inj_tlast_o,
  input logic              timeout_o,
  input logic              isolated_request_o
);

  logic                  in_packet_q;
  logic                  offered_q;
  logic    [COUNT_W-1:0] ar_open_q;
  logic    [COUNT_W-1:0] credit_q;
  logic    [  COUNT_W:0] credit_sum;
  logic    [COUNT_W-1:0] b_credit_q;
  logic    [  COUNT_W:0] b_credit_sum;
  logic                  b_end;
  logic                  write_head;
  logic                  ar_take;
  logic                  r_end;
  logic                  head_offer;
  logic                  read_head;
  ni_tag_t               tag;

  assign ar_take = m_arvalid_o && m_arready_i;
  assign r_end = m_rvalid_i && m_rready_o && m_rlast_i;
  assign tag = head_tag(head_t'(rsp_inj_tdata_o[HEAD_W-1:0]));
  assign head_offer = rsp_inj_tvalid_o && !in_packet_q;
  assign read_head = head_offer && rsp_inj_tready_i && tag.kind == KIND_READ;
  assign b_end = m_bvalid_i && m_bready_o;
  assign write_head = head_offer && rsp_inj_tready_i && tag.kind == KIND_WRITE;

  // Saturate the credits. A timeout or an isolated request raises both, and a
  // late slave answer raises its own again. COUNT_W must cover the answers
  // that can wait at once, or a saturated credit loses real answers.
  assign credit_sum = (COUNT_W + 1)'(credit_q) + (COUNT_W + 1)'(r_end) + (COUNT_W + 1)'(timeout_o)
                    + (COUNT_W + 1)'(isolated_request_o) - (COUNT_W + 1)'(read_head);
  assign b_credit_sum = (COUNT_W + 1)'(b_credit_q) + (COUNT_W + 1)'(b_end)
                      + (COUNT_W + 1)'(timeout_o) + (COUNT_W + 1)'(isolated_request_o)
                      - (COUNT_W + 1)'(write_head);

  // Follow the packet on the response port and the reads at the slave. A
  // read may be answered by its last beat, a timeout or isolation.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
      offered_q   <= 1'b0;
      ar_open_q   <= '0;
      credit_q    <= '0;
      b_credit_q  <= '0;
    end else begin
      if (rsp_inj_tvalid_o && rsp_inj_tready_i) in_packet_q <= !rsp_inj_tlast_o;
      offered_q  <= rsp_inj_tvalid_o && !rsp_inj_tready_i;
      ar_open_q  <= ar_open_q + COUNT_W'(ar_take) - COUNT_W'(r_end);
      credit_q   <= credit_sum[COUNT_W] ? '1 : credit_sum[COUNT_W-1:0];
      b_credit_q <= b_credit_sum[COUNT_W] ? '1 : b_credit_sum[COUNT_W-1:0];
    end
  end

  // Hold an offered flit until it is taken
  a_tgt_stream_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !offered_q || rsp_inj_tvalid_o);

  // Offer read data only for a read answered by its slave, a timeout or isolation
  a_tgt_read_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(head_offer && tag.kind == KIND_READ) || credit_q != '0);

  a_tgt_b_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(head_offer && tag.kind == KIND_WRITE) || b_credit_q != '0);

  // Keep RREADY high while a read issued to the slave has beats to come
  a_tgt_rready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_open_q == '0 || m_rready_o);

endmodule
