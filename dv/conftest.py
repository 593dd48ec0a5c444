# ============================================================================
# conftest.py  Test root for the cocotb suite
# ============================================================================

# Present so that the simulation helpers in this folder import from every
# test file below it.
