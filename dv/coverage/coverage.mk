COV_BUILD ?= build_cov
COV_JOBS ?= 8
COV_RUNS := dv/tests/cases/coverage_runs.txt
COV_FLAGS := --coverage-line

.PHONY: coverage coverage-builds

# the instrumented harness and the FTQ and I-cache benches
coverage-builds: sw harness-cases
	$(MAKE) --no-print-directory $(COV_BUILD)/obj/nfe_harness OBJ=$(COV_BUILD)/obj HARNESS_JOBS=$(COV_JOBS) \
	  PARAMS=$(COV_FLAGS) HARNESS_SV="$(HARNESS_SV) dv/coverage/nfe_cov_dump.sv" \
	  HARNESS_CPP="$(HARNESS_CPP) dv/coverage/nfe_cov_dump.cpp"
	$(MAKE) --no-print-directory BUILD=$(COV_BUILD) \
	  TB_VFLAGS="$(TB_BASE_VFLAGS) $(call verilator_jobs,$(COV_JOBS)) $(COV_FLAGS)" \
	  $(COV_BUILD)/tb/ftq/depth48/tb_ftq $(COV_BUILD)/tb/icache/obj/tb_icache

# line and branch coverage of rtl/ from the harness runs and the FTQ and I-cache benches
coverage: $(SPIKE) coverage-builds
	rm -rf $(COV_BUILD)/data && mkdir -p $(COV_BUILD)/data
	$(COV_BUILD)/tb/ftq/depth48/tb_ftq +seed=1 +cycles=$(TB_FTQ_CYCLES) \
	  +verilator+coverage+file+$(COV_BUILD)/data/tb_ftq.dat > $(COV_BUILD)/data/tb_ftq.log
	$(COV_BUILD)/tb/icache/obj/tb_icache +seed=1 +cycles=$(TB_ICACHE_CYCLES) \
	  +verilator+coverage+file+$(COV_BUILD)/data/tb_icache.dat > $(COV_BUILD)/data/tb_icache.log
	grep -vE '^(#|$$)' $(COV_RUNS) | while IFS= read -r line; do index=$$((index + 1)); printf '%s\0%s\0' $$index "$$line"; done \
	  | xargs -0 -n 2 -P $(COV_JOBS) sh -c 'NFE_COVERAGE_FILE=$(COV_BUILD)/data/run_$$0.dat $(COV_BUILD)/obj/nfe_harness $$1 \
	  > $(COV_BUILD)/data/run_$$0.log 2>&1 || grep -qxF -- "$$1" dv/tests/known_failing.txt \
	  || { echo "coverage: run $$0 failed: $$1"; exit 255; }'
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_BUILD)/data/*.dat
	dv/coverage/report.py $(COV_BUILD)/merged.dat dv/coverage/exclusions.txt
