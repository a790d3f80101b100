// Kept whole in synthesis, which then maps the tag compare against the late translation for
// delay rather than area.
(* keep_hierarchy *)
module nfe_icache_match
  import nfe_pkg::*;
(
    input logic [PPN_W-1:0] ppn_i,
    // valid ways whose tag parity holds
    input logic [1:0][IC_WAYS-1:0] row_good_i,
    input logic [1:0][IC_WAYS-1:0][PPN_W-1:0] row_tag_i,
    input logic [IC_WAYS-1:0] blocked_i,
    output logic [1:0][IC_WAYS-1:0] hits_o,
    output logic [1:0] hit_o,
    output logic [1:0] blocked_hit_o,
    output logic [1:0][IC_WAY_W-1:0] way_o
);

  logic [1:0][IC_WAYS-1:0] match;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      for (int w = 0; w < IC_WAYS; w++) begin
        match[r][w] = row_good_i[r][w] && (row_tag_i[r][w] == ppn_i);
      end
      hits_o[r] = match[r] & ~blocked_i;
      hit_o[r] = |hits_o[r];
      blocked_hit_o[r] = |(match[r] & blocked_i);

      // way of the hit, an OR of the indices
      way_o[r] = '0;
      for (int w = 0; w < IC_WAYS; w++) begin
        way_o[r] = way_o[r] | ({IC_WAY_W{hits_o[r][w]}} & IC_WAY_W'(w));
      end
    end
  end

endmodule
