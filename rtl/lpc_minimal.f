// Lena-PMC minimal build: the default file list with the snoop filter,
// dynamic capacity, patrol scrub and QoS regulators removed through the
// parameters of lpc_top
-GFEATURE_SF=0
-GFEATURE_DC=0
-GFEATURE_SCRUB=0
-GFEATURE_QOS_REG=0
-f rtl/lpc.f
