# Optimization of the top-level testbench objects, read after Vtb_top.mk

# Compile the test procedures of tb_top without optimization. They cannot use
# the precompiled header, which is built for the optimized objects.
Vtb_top_tb_top%.o: private override OPT_FAST := -O0
Vtb_top_tb_top%.o: private override VK_PCH_I_FAST :=
