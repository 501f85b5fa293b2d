// SECDED decoder for a data line of eight granules.
module sfl_data_line_dec
  import sfl_pkg::*;
(
    input  logic       [DataWordBits-1:0] word,
    output line_data_t                    data,
    output poison_t                       corrected,      // single error fixed
    output poison_t                       uncorrectable,  // double error or poison encoding
    output poison_t                       poisoned        // exact poison encoding
);

  localparam int unsigned CodeBits = GranuleBits + GranuleCheckBits;

  for (genvar g = 0; g < Granules; g++) begin : g_granule
    sfl_secded_dec #(
        .DATA_W(GranuleBits)
    ) u_dec (
        .data         (word[g*CodeBits+:GranuleBits]),
        .check        (word[g*CodeBits+GranuleBits+:GranuleCheckBits]),
        .data_fixed   (data[g*GranuleBits+:GranuleBits]),
        .corrected    (corrected[g]),
        .uncorrectable(uncorrectable[g]),
        .poisoned     (poisoned[g])
    );
  end

endmodule
