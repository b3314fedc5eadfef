# Dual-band amplifier and references in NumPy: the band plan, the closed loop
# of the dual-band basis and the pair-capture least-squares check
TESTS += dual_numpy

.PHONY: test-dual_numpy
test-dual_numpy:
	@mkdir -p $(BUILD)/dual_numpy
	$(PYTHON) dv/py/dual.py selfcheck $(BUILD)/dual_numpy
