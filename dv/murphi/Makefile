# Protocol models, run by make model from the top folder (outside CI)
BUILD ?= ../../build/murphi
RUMUR_FLAGS := --deadlock-detection stuck
CFLAGS := -O2 -mcx16

.PHONY: run

run: $(BUILD)/messages $(BUILD)/offer $(BUILD)/offer_late
	$(BUILD)/messages | tail -6
	$(BUILD)/offer | tail -6
	@# A link that answers one cycle late must break the count: the model has to find it
	@if $(BUILD)/offer_late > $(BUILD)/offer_late.log 2>&1; then \
	  echo "offer_late: expected counterexample not found"; exit 1; \
	else \
	  grep -q 'launched only what was committed' $(BUILD)/offer_late.log && \
	  echo "offer_late: counterexample found as expected"; \
	fi

$(BUILD)/%.c: %.m | $(BUILD)
	rumur $(RUMUR_FLAGS) $< --output $@

$(BUILD)/offer_late.c: dnd_offer.m | $(BUILD)
	sed 's/LATE_LINK: false;/LATE_LINK: true;/' $< > $(BUILD)/offer_late.m
	rumur $(RUMUR_FLAGS) $(BUILD)/offer_late.m --output $@

$(BUILD)/messages.c: dnd_messages.m | $(BUILD)
	rumur $(RUMUR_FLAGS) $< --output $@

$(BUILD)/offer.c: dnd_offer.m | $(BUILD)
	rumur $(RUMUR_FLAGS) $< --output $@

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

$(BUILD):
	mkdir -p $@
