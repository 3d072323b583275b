# The lane's own logic has about 1,900 pins around some 1,500 cells, so the core is sized for
# its pins rather than its cells
export CORE_UTILIZATION = 10
