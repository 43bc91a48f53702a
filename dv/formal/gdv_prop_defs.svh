`ifndef GDV_PROP_DEFS_SVH
`define GDV_PROP_DEFS_SVH

// The proofs take immediate assertions, and simulation takes the same expression as concurrent SVA.
`ifdef FORMAL
`define GDV_PROVE(name, expr) always_comb if (rst_n) name: assert (expr);
`define GDV_ASSUME(name, expr) always_comb if (rst_n) name: assume (expr);
`else
`define GDV_PROVE(name, expr) name: assert property (@(posedge clk) disable iff (!rst_n) (expr));
`define GDV_ASSUME(name, expr) name: assume property (@(posedge clk) disable iff (!rst_n) (expr));
`endif

`endif
