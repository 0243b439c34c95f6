// Twiddle factors from two short tables of the 16,384-point circle and one
// complex product. The exponent arrives scaled to 16,384 points and is folded
// into the first octant, the product of the coarse and fine entries gives the
// cosine and sine there, and the octant puts back signs and order. Latency is
// six cycles.
module bz_acq_fft_twiddle
  import bz_acq_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Qualifies the range checks only
    input  logic                             valid_i,
    input  logic                             inverse_i,
    input  logic          [AcqIndexBits-1:0] exponent_i,
    output bz_acq_point_t                    twiddle_o
);

  localparam int unsigned ProductLatency = 3;

  typedef logic [2:0] octant_t;
  typedef logic [5:0] coarse_t;
  typedef logic [5:0] fine_t;

  function automatic bz_acq_point_t coarse_entry(coarse_t index);
    bz_acq_point_t entry;
    case (index)
      6'd0: entry = '{re: 18'sd65536, im: 18'sd0};
      6'd1: entry = '{re: 18'sd65516, im: 18'sd1608};
      6'd2: entry = '{re: 18'sd65457, im: 18'sd3216};
      6'd3: entry = '{re: 18'sd65358, im: 18'sd4821};
      6'd4: entry = '{re: 18'sd65220, im: 18'sd6424};
      6'd5: entry = '{re: 18'sd65043, im: 18'sd8022};
      6'd6: entry = '{re: 18'sd64827, im: 18'sd9616};
      6'd7: entry = '{re: 18'sd64571, im: 18'sd11204};
      6'd8: entry = '{re: 18'sd64277, im: 18'sd12785};
      6'd9: entry = '{re: 18'sd63944, im: 18'sd14359};
      6'd10: entry = '{re: 18'sd63572, im: 18'sd15924};
      6'd11: entry = '{re: 18'sd63162, im: 18'sd17479};
      6'd12: entry = '{re: 18'sd62714, im: 18'sd19024};
      6'd13: entry = '{re: 18'sd62228, im: 18'sd20557};
      6'd14: entry = '{re: 18'sd61705, im: 18'sd22078};
      6'd15: entry = '{re: 18'sd61145, im: 18'sd23586};
      6'd16: entry = '{re: 18'sd60547, im: 18'sd25080};
      6'd17: entry = '{re: 18'sd59914, im: 18'sd26558};
      6'd18: entry = '{re: 18'sd59244, im: 18'sd28020};
      6'd19: entry = '{re: 18'sd58538, im: 18'sd29466};
      6'd20: entry = '{re: 18'sd57798, im: 18'sd30893};
      6'd21: entry = '{re: 18'sd57022, im: 18'sd32303};
      6'd22: entry = '{re: 18'sd56212, im: 18'sd33692};
      6'd23: entry = '{re: 18'sd55368, im: 18'sd35062};
      6'd24: entry = '{re: 18'sd54491, im: 18'sd36410};
      6'd25: entry = '{re: 18'sd53581, im: 18'sd37736};
      6'd26: entry = '{re: 18'sd52639, im: 18'sd39040};
      6'd27: entry = '{re: 18'sd51665, im: 18'sd40320};
      6'd28: entry = '{re: 18'sd50660, im: 18'sd41576};
      6'd29: entry = '{re: 18'sd49624, im: 18'sd42806};
      6'd30: entry = '{re: 18'sd48559, im: 18'sd44011};
      6'd31: entry = '{re: 18'sd47464, im: 18'sd45190};
      6'd32: entry = '{re: 18'sd46341, im: 18'sd46341};
      default: entry = '{re: 18'sd0, im: 18'sd0};
    endcase
    return entry;
  endfunction

  function automatic bz_acq_point_t fine_entry(fine_t index);
    bz_acq_point_t entry;
    unique case (index)
      6'd0:  entry = '{re: 18'sd65536, im: 18'sd0};
      6'd1:  entry = '{re: 18'sd65536, im: 18'sd25};
      6'd2:  entry = '{re: 18'sd65536, im: 18'sd50};
      6'd3:  entry = '{re: 18'sd65536, im: 18'sd75};
      6'd4:  entry = '{re: 18'sd65536, im: 18'sd101};
      6'd5:  entry = '{re: 18'sd65536, im: 18'sd126};
      6'd6:  entry = '{re: 18'sd65536, im: 18'sd151};
      6'd7:  entry = '{re: 18'sd65536, im: 18'sd176};
      6'd8:  entry = '{re: 18'sd65536, im: 18'sd201};
      6'd9:  entry = '{re: 18'sd65536, im: 18'sd226};
      6'd10: entry = '{re: 18'sd65536, im: 18'sd251};
      6'd11: entry = '{re: 18'sd65535, im: 18'sd276};
      6'd12: entry = '{re: 18'sd65535, im: 18'sd302};
      6'd13: entry = '{re: 18'sd65535, im: 18'sd327};
      6'd14: entry = '{re: 18'sd65535, im: 18'sd352};
      6'd15: entry = '{re: 18'sd65535, im: 18'sd377};
      6'd16: entry = '{re: 18'sd65535, im: 18'sd402};
      6'd17: entry = '{re: 18'sd65535, im: 18'sd427};
      6'd18: entry = '{re: 18'sd65534, im: 18'sd452};
      6'd19: entry = '{re: 18'sd65534, im: 18'sd478};
      6'd20: entry = '{re: 18'sd65534, im: 18'sd503};
      6'd21: entry = '{re: 18'sd65534, im: 18'sd528};
      6'd22: entry = '{re: 18'sd65534, im: 18'sd553};
      6'd23: entry = '{re: 18'sd65533, im: 18'sd578};
      6'd24: entry = '{re: 18'sd65533, im: 18'sd603};
      6'd25: entry = '{re: 18'sd65533, im: 18'sd628};
      6'd26: entry = '{re: 18'sd65533, im: 18'sd653};
      6'd27: entry = '{re: 18'sd65532, im: 18'sd679};
      6'd28: entry = '{re: 18'sd65532, im: 18'sd704};
      6'd29: entry = '{re: 18'sd65532, im: 18'sd729};
      6'd30: entry = '{re: 18'sd65532, im: 18'sd754};
      6'd31: entry = '{re: 18'sd65531, im: 18'sd779};
      6'd32: entry = '{re: 18'sd65531, im: 18'sd804};
      6'd33: entry = '{re: 18'sd65531, im: 18'sd829};
      6'd34: entry = '{re: 18'sd65530, im: 18'sd854};
      6'd35: entry = '{re: 18'sd65530, im: 18'sd880};
      6'd36: entry = '{re: 18'sd65530, im: 18'sd905};
      6'd37: entry = '{re: 18'sd65529, im: 18'sd930};
      6'd38: entry = '{re: 18'sd65529, im: 18'sd955};
      6'd39: entry = '{re: 18'sd65529, im: 18'sd980};
      6'd40: entry = '{re: 18'sd65528, im: 18'sd1005};
      6'd41: entry = '{re: 18'sd65528, im: 18'sd1030};
      6'd42: entry = '{re: 18'sd65527, im: 18'sd1056};
      6'd43: entry = '{re: 18'sd65527, im: 18'sd1081};
      6'd44: entry = '{re: 18'sd65527, im: 18'sd1106};
      6'd45: entry = '{re: 18'sd65526, im: 18'sd1131};
      6'd46: entry = '{re: 18'sd65526, im: 18'sd1156};
      6'd47: entry = '{re: 18'sd65525, im: 18'sd1181};
      6'd48: entry = '{re: 18'sd65525, im: 18'sd1206};
      6'd49: entry = '{re: 18'sd65524, im: 18'sd1231};
      6'd50: entry = '{re: 18'sd65524, im: 18'sd1257};
      6'd51: entry = '{re: 18'sd65523, im: 18'sd1282};
      6'd52: entry = '{re: 18'sd65523, im: 18'sd1307};
      6'd53: entry = '{re: 18'sd65522, im: 18'sd1332};
      6'd54: entry = '{re: 18'sd65522, im: 18'sd1357};
      6'd55: entry = '{re: 18'sd65521, im: 18'sd1382};
      6'd56: entry = '{re: 18'sd65521, im: 18'sd1407};
      6'd57: entry = '{re: 18'sd65520, im: 18'sd1432};
      6'd58: entry = '{re: 18'sd65520, im: 18'sd1458};
      6'd59: entry = '{re: 18'sd65519, im: 18'sd1483};
      6'd60: entry = '{re: 18'sd65519, im: 18'sd1508};
      6'd61: entry = '{re: 18'sd65518, im: 18'sd1533};
      6'd62: entry = '{re: 18'sd65517, im: 18'sd1558};
      6'd63: entry = '{re: 18'sd65517, im: 18'sd1583};
    endcase
    return entry;
  endfunction

  logic [10:0] residual;
  logic [11:0] folded;
  octant_t octant_q, octant_table_q;
  coarse_t coarse_q;
  fine_t   fine_q;
  logic inverse_q, inverse_table_q;
  logic valid_q, valid_table_q;
  bz_acq_point_t coarse_value_q, fine_value_q;
  bz_acq_point_t first_octant;
  octant_t [ProductLatency-1:0] octant_pipe_q;
  logic [ProductLatency-1:0] inverse_pipe_q;
  logic swap;
  logic negate_cosine;
  logic negate_sine;
  logic signed [AcqPointBits-1:0] cosine;
  logic signed [AcqPointBits-1:0] sine;
  bz_acq_point_t twiddle_q;

  // Fold into the first octant
  assign residual = exponent_i[10:0];
  assign folded   = exponent_i[11] ? 12'd2048 - {1'b0, residual} : {1'b0, residual};

  always_ff @(posedge clk_i) begin
    octant_q  <= exponent_i[13:11];
    coarse_q  <= folded[11:6];
    fine_q    <= folded[5:0];
    inverse_q <= inverse_i;
  end

  // Tables
  always_ff @(posedge clk_i) begin
    coarse_value_q  <= coarse_entry(coarse_q);
    fine_value_q    <= fine_entry(fine_q);
    octant_table_q  <= octant_q;
    inverse_table_q <= inverse_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      valid_table_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
      valid_table_q <= valid_q;
    end
  end

  // Product of coarse and fine angle
  bz_acq_fft_cmul u_product (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_table_q),
      .a_i      (coarse_value_q),
      .b_i      (fine_value_q),
      .product_o(first_octant)
  );

  always_ff @(posedge clk_i) begin
    octant_pipe_q  <= {octant_pipe_q[ProductLatency-2:0], octant_table_q};
    inverse_pipe_q <= {inverse_pipe_q[ProductLatency-2:0], inverse_table_q};
  end

  // Octant signs and order; the forward transform takes the conjugate
  always_comb begin
    swap = 1'b0;
    negate_cosine = 1'b0;
    negate_sine = 1'b0;
    unique case (octant_pipe_q[ProductLatency-1])
      3'd0: ;
      3'd1: swap = 1'b1;
      3'd2: begin
        swap = 1'b1;
        negate_cosine = 1'b1;
      end
      3'd3: negate_cosine = 1'b1;
      3'd4: begin
        negate_cosine = 1'b1;
        negate_sine   = 1'b1;
      end
      3'd5: begin
        swap = 1'b1;
        negate_cosine = 1'b1;
        negate_sine = 1'b1;
      end
      3'd6: begin
        swap = 1'b1;
        negate_sine = 1'b1;
      end
      3'd7: negate_sine = 1'b1;
    endcase
    if (!inverse_pipe_q[ProductLatency-1]) begin
      negate_sine = !negate_sine;
    end
    cosine = swap ? first_octant.im : first_octant.re;
    sine   = swap ? first_octant.re : first_octant.im;
  end

  always_ff @(posedge clk_i) begin
    twiddle_q.re <= negate_cosine ? -cosine : cosine;
    twiddle_q.im <= negate_sine ? -sine : sine;
  end

  assign twiddle_o = twiddle_q;

endmodule
