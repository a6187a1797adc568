# Tool commands for the make targets

# Simulation: one test build and run, on the threads the runner gives it
# Cap the build threads at the same count. By default five of them stay busy for the
# whole run, which cost a small test 10 to 20% more CPU time than one.
SIM_TEMPLATE := poppy sim --threads {threads} --build-threads {threads} -f {filelist} {cfiles} --top {top} --seed {seed} {args}

# Elaboration check of the synthesizable design
ELAB_TOOL := gatesyn
ELAB_FLAGS := lint --rules chip --no-latches --check-all
elab_cmd = $(ELAB_TOOL) $(ELAB_FLAGS) --top $(1) -D SYNTHESIS --ours $(2) --empty-blackboxes -f $(3)

# Version report
tool_versions = poppy --version; gatesyn --version; laypnr -version; eqcheck --version

# Simulation: build only, so a mutant that does not compile is told from a killed one
SIM_BUILD_TEMPLATE := poppy sim --lint-only -f {filelist} {cfiles} --top {top}

# Simulation: the end-of-run report of one cover point, its label and hit count
SIM_COVER_LINE := ^COVER (\w+) (\d+)$$
