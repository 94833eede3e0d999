# Media arbiter service bound

[tasks]
h2
h3

[options]
mode prove

[engines]
abc pdr

[script]
h2: read_slang lpc_pkg.sv lpc_linked_fifos.sv lpc_media_queues.sv lpc_media_queues_formal.sv --top lpc_media_queues_formal -G NUM_HOSTS=2 -G HOME_ENTRIES=8 -G MAX_WEIGHT=15
h3: read_slang lpc_pkg.sv lpc_linked_fifos.sv lpc_media_queues.sv lpc_media_queues_formal.sv --top lpc_media_queues_formal -G NUM_HOSTS=3 -G HOME_ENTRIES=8 -G MAX_WEIGHT=3
prep -top lpc_media_queues_formal
memory_map
opt -fast

[files]
../../rtl/lpc_pkg.sv
../../rtl/home/lpc_linked_fifos.sv
../../rtl/home/lpc_media_queues.sv
lpc_media_queues_formal.sv
