include $(SEA_ROOT)/syn/config.mk

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100
