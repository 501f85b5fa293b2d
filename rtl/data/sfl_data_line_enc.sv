// SECDED encoder for a data line of eight granules.
module sfl_data_line_enc
  import sfl_pkg::*;
(
    input  line_data_t                    data,
    input  poison_t                       poison,
    output logic       [DataWordBits-1:0] word
);

  localparam int unsigned CodeBits = GranuleBits + GranuleCheckBits;

  for (genvar g = 0; g < Granules; g++) begin : g_granule
    logic [GranuleCheckBits-1:0] check;

    sfl_secded_enc #(
        .DATA_W(GranuleBits)
    ) u_enc (
        .data  (data[g*GranuleBits+:GranuleBits]),
        .poison(poison[g]),
        .check (check)
    );

    assign word[g*CodeBits+:CodeBits] = {check, data[g*GranuleBits+:GranuleBits]};
  end

endmodule
