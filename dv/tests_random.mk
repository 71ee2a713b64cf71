# constrained-random job mixes on fixed seeds: the default build on both simulators,
# the parameter ends on the simulator
# $(call random_run,NAME,SEED,SAMPLE JOBS,PARAMETERS,SIMULATORS[,JOBS PER BATCH,BATCHES])
# A run with SAMPLE JOBS above 0 draws a SAMPLE job after each job with odds
# RANDOM_SAMPLE_ODDS and fails unless it posts that many valid SAMPLE jobs with picks, of
# both modes and two fanouts from 2 on. A run with 0 keeps the generator's own odds and
# requires none.
RANDOM_SAMPLE_ODDS := 0.5
random_run = $(if $(3),,$(error $(1) gives no number of SAMPLE jobs))$(eval $(call \
  cocotb_test,$(1),abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_random_mix,dv/tests dv/tb dv/model,$(4),$(5)))$(foreach \
  sim,$($(1).sims),$(eval build/test/$(1)/$(sim): export ABX_SEED := $(2))$(if $(filter-out \
  0,$(3)),$(eval build/test/$(1)/$(sim): export ABX_RANDOM_SAMPLE := $(RANDOM_SAMPLE_ODDS))$(eval \
  build/test/$(1)/$(sim): export ABX_RANDOM_SAMPLE_MIN := $(3)))$(if $(6),$(eval \
  build/test/$(1)/$(sim): export ABX_RANDOM_JOBS := $(6)))$(if $(7),$(eval \
  build/test/$(1)/$(sim): export ABX_RANDOM_BATCHES := $(7))))

$(call random_run,top_random_mix,1,3,,)
$(call random_run,top_random_mix_seed2,2,3,,)
$(call random_run,top_random_mix_slots16,16,3,-GDEST_SLOTS=16,$(SIM_MAIN))
$(call random_run,top_random_mix_slots128,128,3,-GDEST_SLOTS=128,$(SIM_MAIN))
$(call random_run,top_random_mix_out32,32,3,-GFEAT_OUTSTANDING=32,$(SIM_MAIN))
$(call random_run,top_random_mix_out256,256,3,-GFEAT_OUTSTANDING=256,$(SIM_MAIN))
$(call random_run,top_random_mix_one_port,3,3,-GFEAT_PORTS=1,$(SIM_MAIN))
$(call random_run,top_random_mix_nocache,4,3,-GCACHE_KB=0,$(SIM_MAIN))
$(call random_run,top_random_mix_cache32,5,3,-GCACHE_KB=32,$(SIM_MAIN))
# seed 1 drawn as one batch of four jobs, whose third is a mean over 767-element rows
# with runs of degree-0 nodes, on Verilator in CI
$(call random_run,top_random_mix_four,1,2,,ci-verilator,4,1)
# one batch of two jobs from Verilator start seeds that failed at time 0 while the reset
# had no edge of its own: 1007 with outputs high in reset, 1006 in the s_axil_b hold checker.
# Both keep the jobs they were registered with, which hold no SAMPLE job, and require none.
$(call random_run,top_random_mix_start1006,1006,0,,verilator,2,1)
$(call random_run,top_random_mix_start1007,1007,0,,verilator,2,1)
build/test/top_random_mix_start1006/verilator: SEED := 1006
build/test/top_random_mix_start1007/verilator: SEED := 1007
# soak seed 3015 cut short: batches 0 and 1 in full, whose abort of ring 3 cuts the INT8
# mean job 30544 after 112 of its 144 rows, then the FP32 mean job 30550 alone. Its
# SAMPLE jobs come from the soak's draws and are not required.
$(call random_run,top_random_mix_abort_mean,3015,0,,verilator,8,3)
build/test/top_random_mix_abort_mean/verilator: SEED := 3015
build/test/top_random_mix_abort_mean/verilator: export ABX_RANDOM_FAULTS := 0.5
build/test/top_random_mix_abort_mean/verilator: export ABX_RANDOM_ONLY := \
  0.0,0.1,0.2,0.3,0.4,0.5,0.6,0.7,0.8,1.0,1.1,1.2,1.3,1.4,1.5,1.6,1.7,1.8,1.9,2.4
