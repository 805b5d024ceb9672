# PORT CLOCKS ON THE TREE
# The source latencies of euf_top.sdc are replaced by the arrival of clk at the registers, and
# kept so at every later step of this stage, so the port budgets follow the tree of this layout.
align_virtual_clocks -follow
