// Known-output check of a gate-level run

`ifndef FN_KNOWN_SVH
`define FN_KNOWN_SVH

// OUTPUTS is a concatenation, given once for both its width and its value
`define FN_KNOWN_OUTPUTS(UNIT, OUTPUTS) \
  fn_known_check #( \
      .Unit (UNIT), \
      .Width($bits(OUTPUTS)) \
  ) u_check ( \
      .clk_i    (clk_i), \
      .rst_ni   (rst_ni), \
      .outputs_i(OUTPUTS) \
  );

`endif
