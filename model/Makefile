BUILD ?= $(abspath ../build/model)
TIME_LIMIT ?= 300
export BUILD TIME_LIMIT

.PHONY: all check variants clean

all: check variants

check:
	sh run.sh check

variants:
	sh run.sh variants

clean:
	rm -rf $(BUILD)
