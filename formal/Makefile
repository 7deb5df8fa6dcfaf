BUILD := ../build

.PHONY: all xbar

all: xbar

xbar:
	cd xbar && sby -f xbar.sby -d ../$(BUILD)/xbar_formal
