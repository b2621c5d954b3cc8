# formal proofs, as sby file and task
FORMAL_BUILD ?= $(abspath $(or $(BUILD),build))/formal
FORMAL_TIMEOUT ?= 900
FORMAL_PROOFS := ctxmem:bits8 ctxmem:bits16 ctxmem:cover ctxloop:prove ctxloop:cover \
    ctxloop:xform ctxloop:coverxform ctxcolor:prove ctxcolor:cover dlanecolor:prove dlanecolor:cover \
    txmux:lanes1 txmux:lanes2 txmux:lanes4 txmux:lanes8 txmux:cover4

.PHONY: formal

# an undecided proof, a time-out or a tool error counts as a failure
formal:
	@mkdir -p $(FORMAL_BUILD); \
	passed=0; \
	failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	    file=$${proof%%:*}; \
	    task=$${proof##*:}; \
	    dir=$(FORMAL_BUILD)/$${file}_$${task}; \
	    if (cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f $$file.sby $$task -d $$dir > $$dir.log 2>&1); then \
	        if grep -q "successful proof by k-induction" $$dir.log; then \
	            kind="unbounded, k-induction"; \
	        elif grep -q "reached cover statement" $$dir.log; then \
	            kind="every cover point reached"; \
	        else \
	            steps=$$(grep -o "Checking assertions in step [0-9]*" $$dir.log | awk '{print $$5 + 1}' | sort -n | tail -1); \
	            kind="bounded, $$steps cycles from reset"; \
	        fi; \
	        echo "PASS $$file $$task ($$kind)"; \
	        passed=$$((passed + 1)); \
	    else \
	        echo "FAIL $$file $$task ($$(tail -1 $$dir.log | sed 's/.*DONE/DONE/')), see $$dir.log"; \
	        failed=$$((failed + 1)); \
	    fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
