# Build products

.PHONY: clean
clean:
	rm -rf $(BUILD)
