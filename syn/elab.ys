# ============================================================================
# elab.ys : whole-design elaboration and structural checks
# ============================================================================
read_slang -f rtl/nvu_top.f -I rtl/include --top nvu_top
hierarchy -check -top nvu_top
proc
opt_clean
check -assert -nolatches -noinit
flatten
opt_clean
check -assert -nolatches -noinit
stat
