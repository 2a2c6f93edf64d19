// Extended Hamming SECDED decoder and corrector.
`include "rfa_widths.vh"
module rfa_secded_dec #(
    parameter integer DATA_W  = 64,
    parameter integer CHECK_W = 8
) (
    input  wire [ DATA_W-1:0] data_in,
    input  wire [CHECK_W-1:0] check_in,
    output wire [ DATA_W-1:0] data_out,
    output wire [CHECK_W-1:0] syndrome,
    output wire               single_err,  // corrected
    output wire               double_err   // uncorrectable
);

  `include "rfa_defs.vh"

  localparam integer HAM_W = CHECK_W - 1;
  localparam integer CODE_LAST = DATA_W + HAM_W;  // highest valid Hamming position

  // Same position map as rfa_secded_enc.
  function integer data_position;
    input integer data_index;
    integer step;
    integer position;
    begin
      position = 1;
      for (step = 0; step <= data_index; step = step + 1) begin
        position = position + 1;
        while ((position & (position - 1)) == 0) begin
          position = position + 1;
        end
      end
      data_position = position;
    end
  endfunction

  // SYNDROME
  wire [CHECK_W-1:0] recomputed;

  rfa_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data (data_in),
      .check(recomputed)
  );

  wire [HAM_W-1:0] position_syndrome = recomputed[HAM_W-1:0] ^ check_in[HAM_W-1:0];
  wire             parity_fail = recomputed[HAM_W] ^ check_in[HAM_W] ^ (^position_syndrome);

  // A syndrome past the last position can only come from three or more flips, so it is
  // reported as uncorrectable rather than corrected.
  wire             position_valid = ({1'b0, position_syndrome} <= CODE_LAST[HAM_W:0]);

  assign syndrome = {parity_fail, position_syndrome};
  assign single_err = parity_fail && position_valid;
  assign double_err = (!parity_fail && (position_syndrome != {HAM_W{1'b0}}))
                    || (parity_fail && !position_valid);

  // CORRECTION
  genvar i;
  generate
    for (i = 0; i < DATA_W; i = i + 1) begin : g_fix
      localparam integer POSITION = data_position(i);
      assign data_out[i] = data_in[i] ^ (parity_fail && (position_syndrome == POSITION[HAM_W-1:0]));
    end
  endgenerate

endmodule
