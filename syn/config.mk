# DESIGN
export DESIGN_NAME = lam_slice
export DESIGN_NICKNAME = lam_slice
export PLATFORM = asap7
export SDC_FILE = $(dir $(DESIGN_CONFIG))lam.sdc

# MACROS
LAM_MACROS = fakeregfile_64x64 fakeregfile_32x46 fakeram7_2048x39 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach macro,$(LAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAM_MACROS),$(LIB_DIR)/$(macro).lib)

# Each macro has all of its signal pins on one long edge, on M4, so the halo
# across that edge is the wider one.
export MACRO_PLACE_HALO = 8 2

# The macros have no layout of their own in the platform, so the GDS merge
# leaves them as empty cells.
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# With the snoop filter the slice has about 85,000 um2 of standard cells
# before repair. Its way RAMs of 64 sets are small enough to stay in flops,
# so the macros are those of the slice without it. The macros and their halos
# take about a fifth of the core, and the standard cells about 40% of the rest
# before repair.
export DIE_AREA = 0 0 520 520
export CORE_AREA = 2.16 2.16 517.84 517.84
export PLACE_DENSITY = 0.50

# CLOCK TREE
# The flow's CTS variables set no limit on skew. Smaller sink clusters left
# the RAM macros about 300 ps ahead of the last registers, as the default did,
# so they stay at their defaults and the limit is passed with the layout
# tool's own options (see tools/README.rst).

# TIMING REPAIR
# Hold is repaired to 10 ps above zero. Repaired to zero, one register pair in
# the data pipeline's slot shift came out 1.7 ps short at the fast corner
# after routing, which the repair before it had not seen.
export HOLD_SLACK_MARGIN = 10

# SIGN-OFF REPORT
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))pnr_signoff.tcl
