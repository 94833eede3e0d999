# Media read order

[tasks]
s2e2

[options]
mode prove

[engines]
abc pdr

[script]
s2e2: read_slang lpc_pkg.sv lpc_linked_fifos.sv lpc_media_read.sv lpc_media_read_formal.sv --top lpc_media_read_formal -G READ_BUF_SLOTS=2 -G HOME_ENTRIES=2 -G MEDIA_ID_WIDTH=1
prep -top lpc_media_read_formal
memory_map
opt -fast

[files]
../../rtl/lpc_pkg.sv
../../rtl/home/lpc_linked_fifos.sv
../../rtl/home/lpc_media_read.sv
lpc_media_read_formal.sv
