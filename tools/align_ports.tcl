# Port clock of the layout steps

# The flow's PNR_ALIGN_VIRTUAL_CLOCKS=1 left clk_io at 0 ps in every step (LPN-0034), so each step
# aligns it here, after reading the constraints. Unaligned, every input path was padded with hold
# buffers for the whole tree latency, and every output path lost that latency from its budget.
# The flow sources this file in place of the platform's RC settings, so it reads those first.
source $::env(PLATFORM_DIR)/setRC.tcl
align_virtual_clocks -follow
