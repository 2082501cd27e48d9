# =============================================================================
# elab.ys : structural checks after elaboration
# =============================================================================

proc
opt_clean

# Latches, loops, conflicting drivers, initial values
check -assert -nolatches -noinit

stat
