// Receive stage R4: walks up to eight masked line bits with the ones run and
// classifies each: entered (data or flag prefix), stuffed zero, flag end, abort.
module mdh_rx_scan (
  input  logic [7:0] bits_i,   // bit 0 first on the line
  input  logic [3:0] n_i,      // valid bits, 0..8
  input  logic [2:0] ones_i,   // ones run before bit 0, saturating at 7
  output logic [7:0] enter_o,  // bit i goes into the hold-back
  output logic [7:0] flag_o,   // a flag completes at bit i
  output logic [7:0] abort_o,  // seven ones complete at bit i
  output logic [2:0] ones_o
);
  always_comb begin
    logic [2:0] ones;
    ones = ones_i;
    enter_o = '0;
    flag_o = '0;
    abort_o = '0;
    for (int i = 0; i < 8; i++) begin
      if (i < int'(n_i)) begin
        if (bits_i[i]) begin
          // A one after six ones is an abort; after seven it is idle.
          enter_o[i] = (ones <= 3'd5);
          abort_o[i] = (ones == 3'd6);
          ones = (ones == 3'd7) ? 3'd7 : ones + 3'd1;
        end else begin
          // Zero after five ones is stuffing, after six ends a flag, after seven ends idle.
          enter_o[i] = (ones <= 3'd4);
          flag_o[i] = (ones == 3'd6);
          ones = 3'd0;
        end
      end
    end
    ones_o = ones;
  end
endmodule
