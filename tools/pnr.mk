# Place and route under the stock layout flow

# Run every layout stage with this placer and router in place of the flow's
PNR_EXE := /usr/local/bin/laypnr
PNR_TOOL_VARS = OPENROAD_EXE=$(PNR_EXE)
