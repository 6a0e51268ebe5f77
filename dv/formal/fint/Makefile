ROOT := $(abspath ../../..)
NAME := fint
# ends and slope are undecided at their limits, so only prove and cover run by default
TASKS ?= prove cover

include ../lemma.mk
