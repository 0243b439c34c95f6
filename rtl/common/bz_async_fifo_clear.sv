// Clear handshake of one bz_async_fifo side after its own reset
//
// Our reset raises two levels for the far side: close, which stops its
// transfers at once, and request, which asks it to clear its pointers. The
// request follows a four-phase handshake with the far side's acknowledge, and
// close drops only when the handshake is over. After a reset in the middle
// of a handshake the acknowledge we see may answer an older request. That is
// harmless, because the far side has then stayed closed since it cleared.

module bz_async_fifo_clear (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic ack_i,
    output logic close_o,
    output logic request_o,
    output logic done_o
);

  typedef enum logic [1:0] {
    StateRequest,
    StateRelease,
    StateDone
  } state_e;

  state_e state_q;
  state_e state_next;
  logic   close_q;
  logic   request_q;

  always_comb begin
    state_next = state_q;
    case (state_q)
      StateRequest: begin
        if (ack_i) begin
          state_next = StateRelease;
        end
      end
      StateRelease: begin
        if (!ack_i) begin
          state_next = StateDone;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StateRequest;
      close_q   <= 1'b1;
      request_q <= 1'b1;
    end else begin
      state_q   <= state_next;
      close_q   <= state_next != StateDone;
      request_q <= state_next == StateRequest;
    end
  end

  assign close_o   = close_q;
  assign request_o = request_q;
  assign done_o    = state_q == StateDone;

endmodule
