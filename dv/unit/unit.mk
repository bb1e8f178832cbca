# Unit testbench recipe

include dv/coverage/coverage.mk

# Build a unit testbench for build $* and run it. The arguments are the log
# tag, the output folder, the top module, the sources and the seed.
define unit_tb_recipe
@echo "[$(1)] building the $* testbench"
@mkdir -p $(2)/$*
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --build-jobs 2 -j 2 $(COVERAGE_FLAGS) $(SIM_FLAGS) $(sim_make_flags) \
  --top-module $(3) --Mdir $(2)/$*/obj -o sim \
  rtl/build/$*/blh_build_pkg.sv $(4) $(COVERAGE_SOURCES) > $(2)/$*/build.log 2>&1 \
  || { tail -n 30 $(2)/$*/build.log; exit 1; }
@echo "[$(1)] running the $* testbench, seed $(5)"
rm -f $(2)/$*/coverage.dat
$(2)/$*/obj/sim +verilator+seed+$(5) +verilator+rand+reset+2 \
  $(call coverage_file,$(2)/$*/coverage.dat) \
  | tee $(2)/$*/run.log
@grep -q '^PASS' $(2)/$*/run.log
endef

# Build a unit testbench for build $* into the target's folder. The arguments
# are the test name, the Verilator command and flags, the C++ optimization
# flags and the sources.
define unit_build
@echo "== build $(1) ($*)"
@mkdir -p $(@D)
$(2) $(COVERAGE_FLAGS) $(SIM_FLAGS) $(3) --Mdir $(@D) \
  rtl/build/$*/blh_build_pkg.sv $(4) $(COVERAGE_SOURCES)
endef
