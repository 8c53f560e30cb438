.PHONY: formal

# proofs of dv/formal, unbounded unless a sby file sets a depth
formal:
	dv/formal/run.sh
