.PHONY: all

all:
	command -v rumur >/dev/null || { apt-get update -qq && apt-get install -y -qq rumur; }
	./run_models.sh
