.PHONY: test_front crb_front

test_front:
	bash dv/unit/front/run_front.sh

crb_front:
	cd dv/unit/front && PYTHONDONTWRITEBYTECODE=1 python3 crb_sweep.py
