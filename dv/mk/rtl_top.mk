# Shipped build of the whole block

TOP_F := rtl/pxo_top.f
TOP_CHK_F := rtl/pxo_top_chk.f

# Lint the synthesizable build, and the build with its bound checkers
LINT_BUILDS += pxo_top pxo_top_chk
LINT_TOP_pxo_top := pxo_top
LINT_F_pxo_top := $(TOP_F)
LINT_TOP_pxo_top_chk := pxo_top
LINT_F_pxo_top_chk := $(TOP_F) $(TOP_CHK_F)

# Elaborate the synthesizable build
ELAB_BUILDS += pxo_top
ELAB_TOP_pxo_top := pxo_top
ELAB_F_pxo_top := $(TOP_F)
