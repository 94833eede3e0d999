# Top-level testbench optimization

# Read this file after Vtb_top.mk. Compile the test procedures of tb_top
# without optimization. They cannot use the precompiled header, which is built
# for the optimized objects, so the class files of tb_top, which
# scripts/tests.py joins into one file, keep the optimized rule and the header.
# The joined procedure files keep the name pattern below.
TB_TOP_PROCEDURE_OBJS := $(filter-out Vtb_top_tb_top__03a%,$(filter Vtb_top_tb_top__%.o,$(VK_OBJS_FAST)))
$(TB_TOP_PROCEDURE_OBJS): private override OPT_FAST := -O0
$(TB_TOP_PROCEDURE_OBJS): private override VK_PCH_I_FAST :=
