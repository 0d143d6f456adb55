# Frame-slot ownership model

BUILD ?= ../../build/model

.PHONY: model
model:
	./run_model.sh $(BUILD)
