# reference model: its parts computed a second time in NumPy, read by the model's own test
DV_MODEL_VECTORS := $(DV_OUT)/model/vectors/done

$(DV_MODEL_VECTORS): dv/model/test/model_vectors.py
	@mkdir -p $(dir $@)
	$(PYTHON) dv/model/test/model_vectors.py --out $(dir $@)

dv-model: $(DV_MODEL_VECTORS)
