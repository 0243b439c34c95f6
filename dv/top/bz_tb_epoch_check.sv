// Epoch timer output checker for one instance
module bz_tb_epoch_check (
    input logic sample_clk_i,
    input logic sample_rst_ni,
    input logic sample_valid_i,
    input logic epoch_o_i
);
  int unsigned period = 75000;
  int unsigned errors;
  int unsigned strobes;
  int unsigned sync_strobes;
  int unsigned accepted;
  int unsigned width;
  bit          counting;
  bit          last;
  bit          powered;

  always @(posedge sample_clk_i) begin
    // Random initial state can leave the synchronized reset low from time 0
    // without an edge, so the power-on reset is checked from the second edge.
    if (!sample_rst_ni) begin
      if (epoch_o_i && powered) begin
        errors++;
        $display("ERROR: %m epoch_o high while the sample domain is in reset (t=%0t)", $time);
      end
      counting = 1'b0;
      accepted = 0;
      width    = 0;
    end else begin
      // the first strobe after a start has an unknown phase
      if (epoch_o_i && !last) begin
        if (counting && accepted != period) begin
          errors++;
          $display("ERROR: %m epoch strobe after %0d accepted samples, expected %0d", accepted,
                   period);
        end
        counting = 1'b1;
        accepted = 0;
        strobes++;
      end

      // strobe width
      if (epoch_o_i) begin
        width++;
      end else if (last) begin
        if (width == 2) begin
          sync_strobes++;
        end else if (width != 1) begin
          errors++;
          $display("ERROR: %m epoch strobe of %0d cycles", width);
        end
        width = 0;
      end

      if (sample_valid_i) accepted++;
    end
    last    = sample_rst_ni && epoch_o_i;
    powered = 1'b1;
  end

  // The timer was stopped or restarted: skip the check of the next strobe
  function automatic void restart();
    counting = 1'b0;
  endfunction
endmodule
