# SymbiYosys proofs of dv/formal, outside CI. Every proof must end proven.
.PHONY: formal
formal:
	bash dv/scripts/formal.sh
