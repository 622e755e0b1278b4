module dorl_cfg_cover
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic maint_start_o,
    input maint_cmd_t maint_cmd_o,
    input logic [NumSlices-1:0] maint_err_i
);

  logic start;

  assign start = maint_start_o;

  cov_setway_clean: cover property (@(posedge clk_i) disable iff (!rst_ni)
                                    start && maint_cmd_o.scope == ScopeSetWay && maint_cmd_o.op == MaintClean);
  cov_setway_cleaninv: cover property (@(posedge clk_i) disable iff (!rst_ni)
                                       start && maint_cmd_o.scope == ScopeSetWay && maint_cmd_o.op == MaintCleanInv);
  cov_setway_inv: cover property (@(posedge clk_i) disable iff (!rst_ni)
                                  start && maint_cmd_o.scope == ScopeSetWay && maint_cmd_o.op == MaintInv);
  cov_range_clean: cover property (@(posedge clk_i) disable iff (!rst_ni)
                                   start && maint_cmd_o.scope == ScopeRange && maint_cmd_o.op == MaintClean);
  cov_range_cleaninv: cover property (@(posedge clk_i) disable iff (!rst_ni)
                                      start && maint_cmd_o.scope == ScopeRange && maint_cmd_o.op == MaintCleanInv);
  cov_range_inv: cover property (@(posedge clk_i) disable iff (!rst_ni)
                                 start && maint_cmd_o.scope == ScopeRange && maint_cmd_o.op == MaintInv);
  cov_part_clean: cover property (@(posedge clk_i) disable iff (!rst_ni)
                                  start && maint_cmd_o.scope == ScopePart && maint_cmd_o.op == MaintClean);
  cov_part_cleaninv: cover property (@(posedge clk_i) disable iff (!rst_ni)
                                     start && maint_cmd_o.scope == ScopePart && maint_cmd_o.op == MaintCleanInv);
  cov_part_inv: cover property (@(posedge clk_i) disable iff (!rst_ni)
                                start && maint_cmd_o.scope == ScopePart && maint_cmd_o.op == MaintInv);
  cov_maint_mem_error: cover property (@(posedge clk_i) disable iff (!rst_ni) |maint_err_i);

endmodule
