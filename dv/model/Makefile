# C reference model of the home and its unit test

MODEL_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD := $(abspath $(MODEL_DIR)/../../build/model_c)

CC ?= cc
CFLAGS := -O2 -Wall -Wextra -Werror -std=gnu11 -fPIC
SRCS := $(MODEL_DIR)/hn_model.c $(MODEL_DIR)/hn_model_axi.c $(MODEL_DIR)/hn_model_stash.c
HDRS := $(MODEL_DIR)/hn_model.h $(MODEL_DIR)/hn_model_int.h
OBJS := $(patsubst $(MODEL_DIR)/%.c,$(BUILD)/%.o,$(SRCS))

.PHONY: all lib test clean

all: lib $(BUILD)/test_model

lib: $(BUILD)/libhn_model.so

test: $(BUILD)/test_model
	$(BUILD)/test_model

$(BUILD):
	mkdir -p $@

$(BUILD)/%.o: $(MODEL_DIR)/%.c $(HDRS) | $(BUILD)
	$(CC) $(CFLAGS) -c $< -o $@

$(BUILD)/libhn_model.so: $(OBJS)
	$(CC) -shared -o $@ $(OBJS)

$(BUILD)/test_model: $(MODEL_DIR)/test_model.c $(OBJS) $(HDRS)
	$(CC) $(CFLAGS) $(MODEL_DIR)/test_model.c $(OBJS) -o $@

clean:
	rm -rf $(BUILD)
