# =============================================================================
# file_list.mk  Items of a file list, nested lists followed
# =============================================================================

# $(call cq_list_items,ROOT,LIST) gives every item of LIST and of the lists
# it nests with -f, paths relative to ROOT, the lists themselves included
cq_list_items = $(shell cd $(1) && expand() { \
                  local previous=; echo "$$1"; \
                  for item in $$(sed -e 's://.*::' "$$1"); do \
                    if [ "$$previous" = "-f" ]; then expand "$$item"; \
                    elif [ "$$item" != "-f" ]; then echo "$$item"; fi; \
                    previous="$$item"; \
                  done; }; expand $(2))
