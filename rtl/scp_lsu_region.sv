module scp_lsu_region
  import scp_pkg::*;
(
    input  region_t [   NREGION-1:0] i_regions,
    input  logic    [AXI_ADDR_W-6:0] i_first,
    input  logic    [AXI_ADDR_W-6:0] i_last,
    input  logic                     i_write,
    output logic                     o_inside
);

  logic [NREGION-1:0] hit;

  always_comb begin
    for (int r = 0; r < NREGION; r++) begin
      hit[r] = (i_write ? i_regions[r].w : i_regions[r].r) && (i_regions[r].base <= i_first) &&
          (i_last <= i_regions[r].limit) && (i_first <= i_last);
    end
  end

  assign o_inside = |hit;

endmodule
