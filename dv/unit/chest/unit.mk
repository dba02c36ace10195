# channel estimation: make test_chest from the repository root

CHEST_BUILD := build/chest

.PHONY: test_chest

test_chest:
	bash dv/unit/chest/run_chest.sh
