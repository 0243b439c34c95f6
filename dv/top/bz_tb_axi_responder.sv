// AXI4 subordinate for the manager port: takes any write, refuses reads
module bz_tb_axi_responder (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  bz_pkg::bz_axi_req_t req_i,
    output bz_pkg::bz_axi_rsp_t rsp_o
);
  import bz_pkg::*;

  int unsigned errors;
  int unsigned writes;
  int unsigned open_bursts;
  logic [AxiIdBits-1:0] pending_ids[$];

  bz_axi_req_t last_req;
  bz_axi_rsp_t last_rsp;

  function automatic void fail(string what);
    errors++;
    $display("ERROR: %m %s", what);
  endfunction

  initial rsp_o = '0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_o <= '0;
      open_bursts = 0;
      pending_ids.delete();
    end else begin
      // read channel is tied off
      if (req_i.ar_valid) fail($sformatf("read issued, ar.addr=0x%016h", req_i.ar.addr));
      if (req_i.r_ready) fail("r_ready high");

      // handshake stability
      if (last_req.aw_valid && !last_rsp.aw_ready && (!req_i.aw_valid || req_i.aw != last_req.aw))
        fail("aw changed or dropped before aw_ready");
      if (last_req.w_valid && !last_rsp.w_ready && (!req_i.w_valid || req_i.w != last_req.w))
        fail("w changed or dropped before w_ready");

      // accept writes, answer each burst once its last beat is in
      if (req_i.aw_valid && rsp_o.aw_ready) pending_ids.push_back(req_i.aw.id);
      if (req_i.w_valid && rsp_o.w_ready && req_i.w.last) begin
        open_bursts++;
        writes++;
      end
      if (rsp_o.b_valid && req_i.b_ready) rsp_o.b_valid <= 1'b0;
      if ((!rsp_o.b_valid || req_i.b_ready) && open_bursts > 0 && pending_ids.size() > 0 &&
          $urandom_range(
              3
          ) == 0) begin
        rsp_o.b_valid <= 1'b1;
        rsp_o.b.id    <= pending_ids.pop_front();
        rsp_o.b.resp  <= 2'b00;
        open_bursts--;
      end
      rsp_o.aw_ready <= 1'($urandom_range(1));
      rsp_o.w_ready  <= 1'($urandom_range(1));
    end
    last_req <= req_i;
    last_rsp <= rsp_o;
  end
endmodule
