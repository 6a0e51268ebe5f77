ROOT := $(abspath ../../..)
NAME := ls

include ../lemma.mk
