BUILD ?= ../../build/model
CC ?= cc
CFLAGS ?= -std=c99 -O2 -Wall -Wextra -pedantic

SOURCES := fbref.c fbref_selftest.c fbref_main.c

.PHONY: all test clean

all: $(BUILD)/fbref

$(BUILD)/fbref: $(SOURCES) fbref.h | $(BUILD)
	$(CC) $(CFLAGS) -o $@ $(SOURCES)

$(BUILD):
	mkdir -p $@

test: $(BUILD)/fbref
	$(BUILD)/fbref selftest

clean:
	rm -rf $(BUILD)
