# ============================================================================
# Makefile : reference model library and command line
# ============================================================================

CC      ?= gcc
CFLAGS  ?= -O2 -Wall -Wextra -std=gnu11 -ffp-contract=off
override BUILD := build
SOURCES := bng_tables.c bng_chain.c bng_decoder.c bng_dpi.c bng_occ.c bng_occ_scan.c
OBJECTS := $(SOURCES:%.c=$(BUILD)/%.o)
HEADERS := bng_model.h bng_tables.h bng_dpi.h bng_occ.h bng_occ_scan.h

all: bng_model $(BUILD)/libbng_model.so $(BUILD)/libbng_model.a
	@:

$(BUILD)/%.o: %.c $(HEADERS) | $(BUILD)
	$(CC) $(CFLAGS) -fPIC -c $< -o $@

$(BUILD)/libbng_model.so: $(OBJECTS)
	$(CC) -shared -o $@ $^ -lm

$(BUILD)/libbng_model.a: $(OBJECTS)
	$(AR) rcs $@ $^

bng_model: bng_main.c $(BUILD)/libbng_model.a $(HEADERS)
	$(CC) $(CFLAGS) -o $@ bng_main.c $(BUILD)/libbng_model.a -lm

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD) bng_model

.PHONY: all clean
