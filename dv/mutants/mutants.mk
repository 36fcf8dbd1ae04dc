# Units whose share of the mutant table runs in CI
MUTANT_UNITS += cnu llr common enc cmd reg dma syn hdd pwr sch
