# Units whose share of the mutant table runs in CI
MUTANT_UNITS += cnu llr common enc
