# Wire parasitics of the RAM runs. The platform figures hold, except that the
# clock is routed on M6 and M7 only (MIN_CLK_ROUTING_LAYER in syn/pnr/config.mk),
# so its estimate takes those layers instead of the platform's clock figure.
# The platform figure is more resistive than any routing layer and, over the
# 2 mm from the clock pin to the far macros, made the tree builder place about
# 30 buffer levels.
source $::env(PLATFORM_DIR)/setRC.tcl
set_wire_rc -clock -layers {M6 M7}
