# Receiver host proofs: buffer ownership, one record per window, record FIFO order

RX_FORMAL_DIR := $(BUILD)/rx_formal
RX_FORMAL_TASKS := buffers records order-status order-time order-path cover

# Checks the receiver's benches bind into the host port, so they run every proved property
RX_HOST_CHECKS := dv/formal/rx_host/al_rx_host_check.sv dv/formal/rx_host/al_rx_host_bind.sv

# Each task is a target of its own, so the runner can take them in parallel
.PHONY: formal-rx-host $(addprefix formal-rx-,$(RX_FORMAL_TASKS))
formal-rx-host: $(addprefix formal-rx-,$(RX_FORMAL_TASKS))

$(addprefix formal-rx-,$(RX_FORMAL_TASKS)): formal-rx-%:
	dv/formal/rx_host/run.sh $* $(RX_FORMAL_DIR)

FORMAL += $(addprefix formal-rx-,$(RX_FORMAL_TASKS))
