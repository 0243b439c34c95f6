// Lane-to-bank crossbar: each bank takes the valid lane that names it. The
// engine's bank map never lets two valid lanes name one bank.
module bz_acq_fft_xbar
  import bz_acq_pkg::*;
#(
    parameter type T = logic
) (
    input  logic [AcqLanes-1:0]      valid_i,
    input  logic [AcqLanes-1:0][2:0] bank_i,
    input  T     [AcqLanes-1:0]      data_i,
    output logic [AcqLanes-1:0]      valid_o,
    output T     [AcqLanes-1:0]      data_o
);

  always_comb begin
    for (int unsigned bank = 0; bank < AcqLanes; bank++) begin
      valid_o[bank] = 1'b0;
      data_o[bank]  = '0;
      for (int unsigned lane = 0; lane < AcqLanes; lane++) begin
        if (valid_i[lane] && bank_i[lane] == 3'(bank)) begin
          valid_o[bank] = 1'b1;
          data_o[bank]  = data_o[bank] | data_i[lane];
        end
      end
    end
  end

endmodule
