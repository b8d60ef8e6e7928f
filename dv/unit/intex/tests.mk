INTEX_VECTORS := $(BUILD)/unit/intex

# divide vectors are written at test time by the generator, one file a seed
$(INTEX_VECTORS)/div_vectors_%.txt: dv/unit/intex/div_vectors.py
	@mkdir -p $(@D)
	python3 dv/unit/intex/div_vectors.py --seed $* -o $@

$(eval $(call sim_test,intex,dv/unit/intex/tb.f,tb_intex,1,+div_vectors=$(INTEX_VECTORS)/div_vectors_1.txt))
TEST_DEPS_intex = $(INTEX_VECTORS)/div_vectors_1.txt
