# =============================================================================
# conftest.py : keep pytest out of the cocotb modules
# =============================================================================

# The cocotb modules run inside the simulator only, started by test_top.py.
collect_ignore_glob = ["tests/*", "tb/*"]
