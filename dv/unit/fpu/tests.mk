FPU_TB := dv/unit/fpu/tb.f
FPU_VECTORS := $(BUILD)/unit/fpu

# vectors are written at test time by the softfloat generator, one file a seed
$(FPU_VECTORS)/vectors_%.txt: dv/unit/fpu/fpu_vectors.py
	@mkdir -p $(@D)
	python3 dv/unit/fpu/fpu_vectors.py --seed $* --count 400 -o $@

$(eval $(call sim_test,fpu,$(FPU_TB),tb_fpu,1,+vectors=$(FPU_VECTORS)/vectors_1.txt))
TEST_DEPS_fpu = $(FPU_VECTORS)/vectors_1.txt
$(eval $(call sim_test,fpu_seed2,$(FPU_TB),tb_fpu,2,+vectors=$(FPU_VECTORS)/vectors_2.txt +kill_rate=150))
TEST_DEPS_fpu_seed2 = $(FPU_VECTORS)/vectors_2.txt
$(eval $(call sim_test,fpu_random_start,$(FPU_TB),tb_fpu,3,\
  +vectors=$(FPU_VECTORS)/vectors_3.txt $(call sim_random_start,3,dgf_fpu)))
TEST_DEPS_fpu_random_start = $(FPU_VECTORS)/vectors_3.txt

# divide and square root alone, issued back to back, every result checked
$(FPU_VECTORS)/divider_%.txt: dv/unit/fpu/fpu_vectors.py
	@mkdir -p $(@D)
	python3 dv/unit/fpu/fpu_vectors.py --divider --seed $* --count 5000 -o $@ > $@.classes

FPU_DIV_DRIVE := +kill_rate=0 +flush_rate=0 +eager_div=1 +max_errors=500
$(eval $(call sim_test,fpu_div,$(FPU_TB),tb_fpu,11,\
  +vectors=$(FPU_VECTORS)/divider_11.txt $(FPU_DIV_DRIVE)))
TEST_DEPS_fpu_div = $(FPU_VECTORS)/divider_11.txt
$(eval $(call sim_test,fpu_div_kill,$(FPU_TB),tb_fpu,12,\
  +vectors=$(FPU_VECTORS)/divider_12.txt $(FPU_DIV_DRIVE) +div_kill_rate=30))
TEST_DEPS_fpu_div_kill = $(FPU_VECTORS)/divider_12.txt
